$(eval $(call sby_proof,arbiter,proof reach,300))
