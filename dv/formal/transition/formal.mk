# unbounded; the property-directed run time grows with the load
$(eval $(call sby_proof,transition,proof,3600))
