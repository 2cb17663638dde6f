# unbounded. The property-directed proof took 110 to 663 CPU seconds on one and the same input,
# and 656 to 1,129 under five SAT seeds at a load average of 13 to 30. A loaded CI machine takes
# two to four times the idle time, and one clean-clone run took 1,457 seconds on an idle machine,
# so the limit is an hour and a half.
$(eval $(call sby_proof,wspopen,proof reach,5400))
