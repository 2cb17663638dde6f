# power-aware LBIST: the power monitor of every test, and the tests of budget refusal, aborts,
# resets and bank changes in staggered sessions, with the peak and time measurements
TOP_SOURCES += dv/tb/power_monitor.cpp dv/tb/tests_power.cpp
# the staggered session that also runs on the synthesized netlist
TOP_SOURCES += dv/tb/tests_gate_stagger.cpp

TOP_POWER_TESTS = --test power_budget_refused_tap --test power_budget_refused_cpu --test power_abort_first_run \
  --test power_bank_change --test power_rst_mid_session --test power_trst_mid_session --test power_grant_to_open \
  --test power_pattern_time --test power_peak
# the second core of a seed needs two cores or more
TOP_POWER_MULTICORE_TESTS = --test power_abort_second_core
# one core whose staggered flush is 25,000 cycles: no sweep of abort points
TOP_POWER_LARGE_TESTS = --test power_budget_refused_tap --test power_budget_refused_cpu \
  --test power_rst_mid_session --test power_grant_to_open --test power_pattern_time --test power_peak
TOP_SMALL_TESTS += $(TOP_POWER_TESTS) $(TOP_POWER_MULTICORE_TESTS)
TOP_MID_TESTS += $(TOP_POWER_TESTS) $(TOP_POWER_MULTICORE_TESTS)
TOP_LARGE_TESTS += $(TOP_POWER_LARGE_TESTS)

.PHONY: measure-power-peak measure-stagger-grant-to-open measure-stagger-pattern-time measure-stagger-abort-latency

# peak load per edge at equal weights W, 4 cores at the default point and 8 at the small point
$(eval $(call top_list,power_peak,default small,--test power_peak))
measure-power-peak: top-build-default top-build-small $(SHARED)/vectors/repair.txt
	@set -o pipefail; for point in $(top_list_points_power_peak); do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) $(top_list_options_power_peak) | grep '^power-peak' || exit 1; \
	done

# grant to open with a staggered entry flush, the slow-flush exception to MAX_CHAIN_LEN + 200
$(eval $(call top_list,stagger_grant_to_open,small mid default large,--test power_grant_to_open))
measure-stagger-grant-to-open: top-build-small top-build-mid top-build-default top-build-large \
  $(SHARED)/vectors/repair.txt
	@set -o pipefail; for point in $(top_list_points_stagger_grant_to_open); do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) $(top_list_options_stagger_grant_to_open) | \
	    grep '^grant-to-open-staggered' || exit 1; \
	done

# capture phases of staggered patterns against 2D + n(8 + 3G) + (n - 1)G
$(eval $(call top_list,stagger_pattern_time,small default,--test power_pattern_time))
measure-stagger-pattern-time: top-build-small top-build-default $(SHARED)/vectors/repair.txt
	@set -o pipefail; for point in $(top_list_points_stagger_pattern_time); do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) $(top_list_options_stagger_pattern_time) | \
	    grep '^stagger-pattern-time' || exit 1; \
	done

# abort to mission with a staggered flush, at most that flush plus 32 cycles
$(eval $(call top_list,stagger_abort_latency,small default,--test power_abort_first_run \
  --test power_abort_second_core --test power_trst_mid_session))
measure-stagger-abort-latency: top-build-small top-build-default $(SHARED)/vectors/repair.txt
	@set -o pipefail; for point in $(top_list_points_stagger_abort_latency); do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) $(top_list_options_stagger_abort_latency) | \
	    grep '^power-abort-latency' || exit 1; \
	done

# eight cores at SHIFT_DIV 6, where the reset slots put two cores on edges 0 and 1
TOP_TESTS += top-power-stagger
.PHONY: top-power-stagger
$(eval $(call top_list,power_stagger,stagger,$$(TOP_POWER_TESTS) $$(TOP_POWER_MULTICORE_TESTS)))
top-power-stagger: top-build-stagger $(SHARED)/vectors/repair.txt
	$(BUILD)/top_stagger/top_stagger $(TOP_RUN) $(top_list_options_power_stagger)
