# unbounded, one task per group of properties; the flush task runs at its own small size
$(eval $(call sby_proof,scanport,closed flush,1800))
