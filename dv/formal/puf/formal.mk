$(eval $(call sby_proof,puf,proof reach,300))
