# unbounded, the two tasks side by side. The limit is about four times the longest bound task
# seen (304 CPU seconds under five SAT seeds), because a loaded CI machine took two to four times
# the idle time.
$(eval $(call sby_proof,transition,proof bound,1200))
