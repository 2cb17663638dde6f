# unbounded; the property-directed run time grows with the load, and the two tasks run side by side
$(eval $(call sby_proof,transition,proof bound,3600))
