$(eval $(call sby_proof,wspopen,proof reach,2400))
