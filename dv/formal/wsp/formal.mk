$(eval $(call sby_proof,wsp,proof reach,300))
