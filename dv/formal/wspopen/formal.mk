# unbounded; the property-directed run takes 3 to 7 CPU-minutes, depending on its order of work
$(eval $(call sby_proof,wspopen,proof reach,3000))
