$(eval $(call sby_proof,crossing,order delivery reach,300))
