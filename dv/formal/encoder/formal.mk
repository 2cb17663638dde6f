$(eval $(call sby_proof,encoder,proof reach,300))
