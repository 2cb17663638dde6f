$(eval $(call sby_proof,wrapper,proof outputs reach reach_outputs,300))
