$(eval $(call sby_proof,march,proof reach,300))
