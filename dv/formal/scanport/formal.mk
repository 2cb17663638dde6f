# unbounded, one task per group of properties; the flush task runs at its own small size and
# sets the limit
$(eval $(call sby_proof,scanport,closed flush,1200))
