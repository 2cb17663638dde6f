# the reach task took up to 160 s of wall-clock time on a loaded core
$(eval $(call sby_proof,repair,proof reach,600))
