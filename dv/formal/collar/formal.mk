$(eval $(call sby_proof,collar,proof reach,300))
