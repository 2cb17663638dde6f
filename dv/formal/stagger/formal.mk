# Unbounded: the structural LBIST properties by property-directed reachability, the budget from
# them in the same cycle, and the flush by k-induction at depth 8; the covers show each case is
# reached. The target took about 4 minutes on 8 busy cores and its tasks up to 589 CPU seconds
# together under load, so the limit allows for 2 busy cores.
$(eval $(call sby_proof,stagger,lbist budget flush reach_lbist reach_flush,2700))
