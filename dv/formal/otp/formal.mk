$(eval $(call sby_proof,otp,proof reach,300))
