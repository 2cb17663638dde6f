# the reach covers lie past two WIR checks, at a depth of 48 and more, and take minutes
$(eval $(call sby_proof,select,proof reach,1200))
