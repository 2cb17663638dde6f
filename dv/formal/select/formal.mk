# the reach task took 230 s of wall-clock time on one loaded core
$(eval $(call sby_proof,select,proof reach,900))
