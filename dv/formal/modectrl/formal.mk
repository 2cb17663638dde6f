$(eval $(call sby_proof,modectrl,proof reach,300))
