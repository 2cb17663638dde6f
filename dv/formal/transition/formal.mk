# unbounded, the two tasks side by side. The limit is about five times the longest bound task
# seen (219 CPU seconds), because a loaded CI machine took two to four times the idle time.
$(eval $(call sby_proof,transition,proof bound,1200))
