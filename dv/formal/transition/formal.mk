# unbounded, the two tasks side by side. The limit is about eight times the longest bound task
# seen (304 CPU seconds under five SAT seeds), because a loaded CI machine took two to four times
# the idle time, and a clean-clone run at a load average of 25 ran past 20 minutes.
$(eval $(call sby_proof,transition,proof bound,2400))
