$(eval $(call sby_proof,wrapper,proof outputs reach,300))
