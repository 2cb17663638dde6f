# unbounded at RS_T 2 and 4
$(eval $(call sby_proof,solver,t2 t4,1200))
