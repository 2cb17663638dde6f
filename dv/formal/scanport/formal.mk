# unbounded, one task per group of properties; the property-directed run time grows with the load
$(eval $(call sby_proof,scanport,closed flush,3600))
