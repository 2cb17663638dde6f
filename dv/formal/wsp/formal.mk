$(eval $(call sby_proof,wsp,proof release reach,300))
