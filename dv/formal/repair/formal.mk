$(eval $(call sby_proof,repair,proof reach,900))
