$(eval $(call sby_proof,select,proof reach,300))
