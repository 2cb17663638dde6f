TOP_SOURCES = $(RTL_FILES) rtl/bfs_wrapper.sv dv/core/bfs_sample_core.sv dv/core/tb_core_complex.sv dv/tb/tb_top.sv \
  dv/tb/bench.cpp dv/tb/tests.cpp dv/tb/main.cpp dv/model/bfs_model.cpp dv/model/scan_model.cpp \
  dv/model/core_model.cpp dv/model/wrapper_model.cpp dv/model/complex_model.cpp dv/model/lbist_model.cpp dv/tb/lbist_checker.cpp dv/tb/tests_lbist.cpp \
  dv/tb/apb_bench.cpp dv/tb/tests_apb.cpp dv/model/apb_model.cpp dv/tb/lbist_dump.cpp \
  dv/tb/tests_corner.cpp dv/model/puf_model.cpp
# the testbench memories with their collars and bus stages sit beside the block
TOP_SOURCES += rtl/bfs_mbist_stage.sv rtl/bfs_mbist_collar.sv dv/mem/tb_mem_pkg.sv dv/mem/bfs_sram_model.sv \
  dv/mem/tb_memories.sv dv/model/mbist_model.cpp dv/tb/tests_mbist.cpp
# refused challenges, early responses and nonces from repeated entropy
TOP_SOURCES += dv/tb/tests_auth.cpp
TOP_FLAGS = -CFLAGS -I$(ROOT)/dv/model -CFLAGS -I$(ROOT)/dv/tb --output-split 4000 --output-split-cfuncs 1000
TOP_RUN = +verilator+rand+reset+2

# Every --test list that a target hands to a top-level model is declared with $(call top_list,name,
# points,options), and the target passes $(top_list_options_<name>). top-test-names runs each list
# with --list on the model of each of its points.
TOP_LISTS :=
define top_list
TOP_LISTS += $(1)
top_list_points_$(1) := $(2)
top_list_options_$(1) = $(3)
endef

# the sweep points run the tests that depend on the configuration
TOP_SWEEP_TESTS = --test compressed_manufacturing --test full_returned --test abort_phases \
  --test flush_two_stuck_chains --test rst_mid_shift_compressed --test reauthenticate \
  --test config_interleave --test record_parity_errors --test record_correctable_errors \
  --test record_five_errors --test record_miscorrection $(TOP_LBIST_SWEEP_TESTS) $(TOP_APB_SWEEP_TESTS)

# lbist depends on the phase shifter, the fold, the flush length and the shift divider
TOP_LBIST_SWEEP_TESTS = --test lbist_core_model --test lbist_manufacturing --test lbist_stuck_fault \
  --test lbist_count_zero --test lbist_random_a --test lbist_abort_phases

# the bank window follows the chain count, and a scheduler run the flush length
TOP_APB_SWEEP_TESTS = --test apb_protocol --test scheduler_pass

# memory BIST over every memory of the point, and the apb abort in each phase of a run
TOP_MBIST_SWEEP_TESTS = --test mbist_sweep --test mbist_apb_abort_phases --test mbist_algorithms
TOP_SWEEP_TESTS += $(TOP_MBIST_SWEEP_TESTS)

# aborts from both sources in every phase, at the two points where the flush is short
TOP_ABORT_SWEEP_TESTS = --test abort_sources_compressed --test lbist_abort_sources --test abort_sources_cpu_run

TOP_TESTS += top-records top-default top-small top-mid top-large top-idle
.PHONY: top-records top-default top-small top-mid top-large top-idle top-build-default \
  top-build-small top-build-mid top-build-large top-build-idle measure-grant-to-open top-lbist-total

# One model per sweep point, shared by every target of that point. Sources and flags are read
# when the model is built, so later additions to them count. The two points with long runs are
# compiled with full optimization.
TOP_POINTS = default small mid large idle
top_define_default =
top_define_small = +define+TB_POINT_SMALL
top_define_mid = +define+TB_POINT_MID
top_define_large = +define+TB_POINT_LARGE
top_define_idle = +define+TB_POINT_IDLE
MODEL_OPT_top_default = -O2
MODEL_OPT_top_large = -O2
$(foreach point,$(TOP_POINTS),$(eval $(call model,top_$(point),tb_top,$$(TOP_SOURCES),$$(TOP_FLAGS) $(top_define_$(point)))))
$(foreach point,$(TOP_POINTS),$(eval top-build-$(point): build-top_$(point)))

# The harness includes the model's class header, which is the same at the small, mid and idle
# points and differs at the default and large points, where the simulator inlines the S-box. In
# the whole suite the mid and idle points wait for the small point, so they take its harness
# objects from the compiler cache instead of compiling them alongside it.
ifneq ($(filter all test coverage mutants,$(MAKECMDGOALS)),)
build-top_mid build-top_idle: | build-top_small
endif

top-records: top-build-default
	$(BUILD)/top_default/top_default --dump-records $(BUILD)/top_default/records.txt
	python3 dv/tb/rs_check.py $(BUILD)/top_default/records.txt

# The default point's tests run in TOP_DEFAULT_SHARDS processes, each taking every N-th test, so
# that no single run sets the length of the suite. The processes of one model write their coverage
# counts to files named by their own process IDs, so they can run at once.
TOP_DEFAULT_SHARDS = 4
top_default_shard_targets = $(addprefix top-default-shard-,$(shell seq 0 $$(($(TOP_DEFAULT_SHARDS) - 1))))
.PHONY: $(top_default_shard_targets) top-default-latency

top-default: $(top_default_shard_targets) top-default-latency

$(top_default_shard_targets): top-default-shard-%: top-build-default $(SHARED)/vectors/repair.txt
	$(BUILD)/top_default/top_default $(TOP_RUN) --test-all --shard $*/$(TOP_DEFAULT_SHARDS)

$(eval $(call top_list,default_latency,default,--otp-latency 23 --test compressed_manufacturing \
  --test attempt_log_cut --test lifetime_lock --test random_sessions_a))
top-default-latency: top-build-default $(SHARED)/vectors/repair.txt
	$(BUILD)/top_default/top_default $(TOP_RUN) $(top_list_options_default_latency)

$(eval $(call top_list,small,small,$$(TOP_SWEEP_TESTS) $$(TOP_ABORT_SWEEP_TESTS) $$(TOP_SMALL_TESTS)))
top-small: top-build-small
	$(BUILD)/top_small/top_small $(TOP_RUN) $(top_list_options_small)

$(eval $(call top_list,mid,mid,$$(TOP_SWEEP_TESTS) $$(TOP_ABORT_SWEEP_TESTS) $$(TOP_MID_TESTS)))
top-mid: top-build-mid
	$(BUILD)/top_mid/top_mid $(TOP_RUN) $(top_list_options_mid)

$(eval $(call top_list,large,large,$$(TOP_SWEEP_TESTS) $$(TOP_LARGE_TESTS)))
top-large: top-build-large
	$(BUILD)/top_large/top_large $(TOP_RUN) $(top_list_options_large)

$(eval $(call top_list,idle,idle,--test grant_expiry_idle --test compressed_manufacturing \
  --test lbist_grant_expiry --test idle_expiry_rekeys --test idle_expiry_meets_apply \
  --test idle_expiry_meets_challenge --test mbist_idle_expiry $$(TOP_IDLE_TESTS)))
top-idle: top-build-idle
	$(BUILD)/top_idle/top_idle $(TOP_RUN) $(top_list_options_idle)

measure-grant-to-open: top-build-small top-build-mid top-build-default top-build-large
	@printf '%-14s %-8s %-8s %-8s %s\n' MAX_CHAIN_LEN cycles limit result first-pattern-stalls
	@set -o pipefail; for point in small mid default large; do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) --measure-grant-to-open | \
	    awk '/^grant-to-open/ { printf "%-14s %-8s %-8s %-8s %s\n", $$3, $$5, $$7, $$8, $$10 }' || exit 1; \
	done

# scrambler tests and the keystream stall measurement
TOP_SOURCES += dv/tb/scan_tester.cpp dv/tb/tests_scramble.cpp
TOP_SWEEP_TESTS += --test scramble_compressed --test scramble_full --test keystream_underrun \
  --test challenge_rekeys --test abort_in_entry_flush --test apply_keeps_stream --test scramble_random_a \
  --test scramble_extreme_settings
# points at which the keystream falls short at L = 1
TOP_LARGE_TESTS = --test abort_in_keystream_stall
.PHONY: measure-keystream-stalls

measure-keystream-stalls: top-build-default top-build-large
	@set -o pipefail; for point in default large; do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) --measure-keystream-stalls | grep '^keystream-stalls' || exit 1; \
	done

# 2^20 patterns at the small point, outside the test target because of its run time
$(eval $(call top_list,lbist_total,small,--test lbist_full_total))
top-lbist-total: top-build-small
	$(BUILD)/top_small/top_small $(TOP_RUN) $(top_list_options_lbist_total)

# memory repair: slot images and records from reedsolo, checked against galois
# in a group of its own, because the longest run waits for it
$(eval $(call vectors,repair,dv/tb/repair_vectors.py,--rs-t 2 --rs-t 3 --rs-t 4 --rs-t 8,top))
TOP_SOURCES += dv/tb/repair_env.cpp dv/tb/tests_repair.cpp

# PUF device key: enrollment, boot reconstruction and the key port
TOP_SOURCES += dv/tb/puf_env.cpp dv/tb/tests_puf.cpp
TOP_SWEEP_TESTS += --test puf_boot_reconstruct --test puf_enroll_cpu
TOP_RUN += --repair-vectors $(SHARED)/vectors/repair.txt

# Known failures, one test name and its reason a line. A listed test still runs wherever it is
# named and prints its result, its failure leaves the run passing, and its pass fails the run.
TOP_KNOWN_FAILURES_FILE = dv/tb/known_failures.txt
ifeq ($(wildcard $(TOP_KNOWN_FAILURES_FILE)),)
$(error $(TOP_KNOWN_FAILURES_FILE) is missing)
endif
TOP_KNOWN_FAILURES := $(shell awk '{ print $$1 }' $(TOP_KNOWN_FAILURES_FILE))
TOP_RUN += $(addprefix --known-failure ,$(TOP_KNOWN_FAILURES))
$(addprefix top-,$(TOP_POINTS)): $(SHARED)/vectors/repair.txt

# points with one spare row run the repair tests that need no second spare
TOP_REPAIR_SMALL_TESTS = --test repair_one_row_each --test repair_rows_beyond_spares --test repair_hard_tap \
  --test repair_boot_slots --test repair_nothing_to_program --test repair_torn_points \
  --test repair_abort_chain_shift --test repair_refused_returned
TOP_REPAIR_MID_TESTS = --test repair_one_row_each --test repair_one_unrepairable --test repair_hard_tap \
  --test repair_boot_slots
# eight memories of two spares fill the record
TOP_REPAIR_LARGE_TESTS = --test repair_hard_record_full --test repair_hard_tap --test repair_boot_slots \
  --test repair_four_slots --test repair_torn_points --test repair_spare_retired
TOP_SMALL_TESTS = $(TOP_REPAIR_SMALL_TESTS)
TOP_MID_TESTS = $(TOP_REPAIR_MID_TESTS)
TOP_LARGE_TESTS += $(TOP_REPAIR_LARGE_TESTS)

.PHONY: measure-repair-times
$(eval $(call top_list,repair_times,default,--test repair_program_time))
measure-repair-times: top-build-default $(SHARED)/vectors/repair.txt
	@set -o pipefail; $(BUILD)/top_default/top_default $(TOP_RUN) $(top_list_options_repair_times) | \
	  grep -E '^repair-(program|boot)|passed'

# PUF sessions: the default point's tests run beside its --test-all run, the small and large
# points enroll and boot at their R and RS_T, and the idle point lets the grant expire in each phase
TOP_SOURCES += dv/tb/tests_puf_sessions.cpp
TOP_PUF_DEFAULT_TESTS = --test puf_key_sessions --test puf_key_no_flush --test puf_key_returned \
  --test puf_key_core_held --test puf_boot_time --test puf_enroll_time --test puf_unstable \
  --test puf_apb_abort_phases --test puf_tap_abort_phases --test puf_trst_phases --test puf_seal_window \
  --test puf_two_sealed --test puf_rst_mid_reconstruction --test puf_rst_mid_enrollment \
  --test puf_key_check_value --test puf_check_mismatch --test puf_refusals --test puf_challenge_waits \
  --test puf_entropy --test puf_otp_errors --test puf_boot_corrections --test puf_key_full_returned \
  --test puf_abort_exit_flush --test puf_advance_in_enrollment
TOP_SMALL_TESTS += --test puf_boot_time --test puf_enroll_boot --test puf_boot_corrections
TOP_MID_TESTS += --test puf_boot_corrections
TOP_LARGE_TESTS += --test puf_enroll_boot --test puf_enroll_with_repair --test puf_boot_corrections
TOP_IDLE_TESTS += --test puf_idle_expiry_phases

TOP_TESTS += top-puf
.PHONY: top-puf measure-puf-times
$(eval $(call top_list,puf,default,$$(TOP_PUF_DEFAULT_TESTS)))
top-puf: top-build-default $(SHARED)/vectors/repair.txt
	$(BUILD)/top_default/top_default $(TOP_RUN) $(top_list_options_puf)

# boot and reconstruction time at OTP read latency 8 and 23, and enrollment time with 32-cycle programs
$(eval $(call top_list,puf_times,default,--test puf_boot_time --test puf_enroll_time))
measure-puf-times: top-build-default $(SHARED)/vectors/repair.txt
	@set -o pipefail; $(BUILD)/top_default/top_default $(TOP_RUN) $(top_list_options_puf_times) | \
	  grep -E '^puf-(boot|enroll)|passed'

# quiesce limits, refusals beside a failed WIR check and back-to-back run commands
TOP_SOURCES += dv/tb/tests_repairs.cpp

# core wrappers: the wrapper port and override checker, sessions with mixed instructions, faults on
# the port and between the cores, aborts in the load and resets. The default point runs them in
# its full run, the other points in their own lists, and top-wrappers runs them alone.
TOP_SOURCES += dv/tb/wrapper_env.cpp dv/tb/tests_wrapper.cpp
TOP_WRAPPER_TESTS = --test wrapper_intest_one_core --test wrapper_extest_all --test wrapper_intest_all \
  --test wrapper_full_stitch --test wrapper_full_intest_one_core --test wrapper_full_intest_all --test wrapper_secret_capture --test wrapper_lbist_mixed --test wrapper_core_stuck_cell \
  --test wrapper_refused_bypass --test wrapper_refused_reserved --test wrapper_refused_cpu --test wrapper_bank_write_in_load \
  --test wrapper_repair_intact --test wrapper_infield_lbist --test wrapper_mbist_session --test wrapper_enroll_session \
  --test wrapper_failed_flush_in_session --test wrapper_reset_stuck --test wrapper_so_stuck --test wrapper_update_stuck \
  --test wrapper_change_in_session --test wrapper_abort_load_apb --test wrapper_abort_load_tap \
  --test wrapper_abort_load_trst --test wrapper_abort_exit_check --test wrapper_rst_mid_load --test wrapper_rst_mid_session \
  --test wrapper_grant_to_open
# the line between cores and a short WIR chain need two cores or more
TOP_WRAPPER_LINE_TESTS = --test wrapper_link_stuck --test wrapper_link_stuck_zero --test wrapper_link_bridge \
  --test wrapper_chain_short
# one core of 4,096 cells per chain: the sessions, the refusal and a read-back mismatch
TOP_WRAPPER_LARGE_TESTS = --test wrapper_intest_all --test wrapper_extest_all --test wrapper_lbist_mixed \
  --test wrapper_refused_bypass --test wrapper_so_stuck --test wrapper_grant_to_open
TOP_WRAPPER_IDLE_TESTS = --test wrapper_grant_expiry_load --test wrapper_grant_to_open
# random runs: codes in both banks, both owners, every exit, cuts of the load and port faults
TOP_SOURCES += dv/tb/tests_wrapper_random.cpp
TOP_WRAPPER_TESTS += --test wrapper_random_a --test wrapper_random_b --test wrapper_random_returned \
  --test wrapper_random_cuts_a --test wrapper_random_cuts_b --test wrapper_random_faults
TOP_SMALL_TESTS += $(TOP_WRAPPER_TESTS) $(TOP_WRAPPER_LINE_TESTS)
TOP_MID_TESTS += $(TOP_WRAPPER_TESTS) $(TOP_WRAPPER_LINE_TESTS)
TOP_LARGE_TESTS += $(TOP_WRAPPER_LARGE_TESTS)
TOP_IDLE_TESTS += $(TOP_WRAPPER_IDLE_TESTS)

.PHONY: top-wrappers top-wrappers-default top-wrappers-small top-wrappers-mid top-wrappers-large \
  top-wrappers-idle measure-wrapper-grant-to-open measure-wrapper-abort-latency
top-wrappers: top-wrappers-default top-wrappers-small top-wrappers-mid top-wrappers-large top-wrappers-idle

$(eval $(call top_list,wrappers,default small mid,$$(TOP_WRAPPER_TESTS) $$(TOP_WRAPPER_LINE_TESTS)))
$(eval $(call top_list,wrappers_large,large,$$(TOP_WRAPPER_LARGE_TESTS)))
$(eval $(call top_list,wrappers_idle,idle,$$(TOP_WRAPPER_IDLE_TESTS)))
top-wrappers-default: top-build-default $(SHARED)/vectors/repair.txt
	$(BUILD)/top_default/top_default $(TOP_RUN) $(top_list_options_wrappers)

top-wrappers-small: top-build-small $(SHARED)/vectors/repair.txt
	$(BUILD)/top_small/top_small $(TOP_RUN) $(top_list_options_wrappers)

top-wrappers-mid: top-build-mid $(SHARED)/vectors/repair.txt
	$(BUILD)/top_mid/top_mid $(TOP_RUN) $(top_list_options_wrappers)

top-wrappers-large: top-build-large $(SHARED)/vectors/repair.txt
	$(BUILD)/top_large/top_large $(TOP_RUN) $(top_list_options_wrappers_large)

top-wrappers-idle: top-build-idle $(SHARED)/vectors/repair.txt
	$(BUILD)/top_idle/top_idle $(TOP_RUN) $(top_list_options_wrappers_idle)

# grant to scan open with the instruction load at every point, and the abort latency over the
# steps of the load from each source at the two points with the most cores and, for the grant
# expiry, at the idle point
$(eval $(call top_list,wrapper_grant_to_open,small mid default large idle,--test wrapper_grant_to_open))
measure-wrapper-grant-to-open: top-build-small top-build-mid top-build-default top-build-large top-build-idle \
  $(SHARED)/vectors/repair.txt
	@set -o pipefail; for point in $(top_list_points_wrapper_grant_to_open); do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) $(top_list_options_wrapper_grant_to_open) | \
	    grep '^wrapper-grant-to-open' || exit 1; \
	done

$(eval $(call top_list,wrapper_abort_latency,small default,--test wrapper_abort_load_apb \
  --test wrapper_abort_load_tap --test wrapper_abort_load_trst))
$(eval $(call top_list,wrapper_abort_latency_idle,idle,--test wrapper_grant_expiry_load))
measure-wrapper-abort-latency: top-build-small top-build-default top-build-idle $(SHARED)/vectors/repair.txt
	@set -o pipefail; for point in $(top_list_points_wrapper_abort_latency); do \
	  $(BUILD)/top_$$point/top_$$point $(TOP_RUN) $(top_list_options_wrapper_abort_latency) | \
	    grep '^wrapper-abort-latency' || exit 1; \
	done; \
	$(BUILD)/top_idle/top_idle $(TOP_RUN) $(top_list_options_wrapper_abort_latency_idle) | grep '^wrapper-abort-latency'

# Power-aware LBIST: stagger on and off, diagnosis by core, the budget check and its refusals. The
# default point runs them in its full run. The stagger point has eight cores at SHIFT_DIV 6, which
# no other point has, and otherwise the small point's settings.
TOP_SOURCES += dv/tb/tests_stagger.cpp
TOP_STAGGER_TESTS = --test stagger_signatures --test stagger_diagnosis --test stagger_budget_tap_one_seed \
  --test stagger_budget_tap_sixteen_seeds --test stagger_budget_cpu_one_seed --test stagger_budget_cpu_sixteen_seeds \
  --test stagger_budget_all_left_out --test stagger_infield_live_terminals
TOP_SMALL_TESTS += $(TOP_STAGGER_TESTS) --test stagger_extest_refused --test stagger_register_words
TOP_MID_TESTS += $(TOP_STAGGER_TESTS) --test stagger_extest_refused
# one core of 4,096 cells a chain at SHIFT_DIV 6, where a staggered flush takes 25,000 cycles
TOP_LARGE_TESTS += --test stagger_signatures --test stagger_diagnosis --test stagger_budget_tap_one_seed \
  --test stagger_register_words

TOP_TESTS += top-stagger
.PHONY: top-stagger top-build-stagger
top_define_stagger = +define+TB_POINT_STAGGER
$(eval $(call model,top_stagger,tb_top,$$(TOP_SOURCES),$$(TOP_FLAGS) $(top_define_stagger)))
top-build-stagger: build-top_stagger
ifneq ($(filter all test coverage mutants,$(MAKECMDGOALS)),)
build-top_stagger: | build-top_small
endif

$(eval $(call top_list,stagger,stagger,$$(TOP_STAGGER_TESTS) --test stagger_register_words $$(TOP_LBIST_SWEEP_TESTS)))
top-stagger: top-build-stagger $(SHARED)/vectors/repair.txt
	$(BUILD)/top_stagger/top_stagger $(TOP_RUN) $(top_list_options_stagger)

# Each list of TOP_LISTS runs with --list on the model of each of its points, known failures
# included, which prints the chosen tests without running them. A name that is no test fails the
# target, also for the lists that the test target does not run.
TOP_TESTS += top-test-names
.PHONY: top-test-names
top-test-names: $(addprefix top-build-,$(TOP_POINTS) stagger)
	@$(foreach list,$(TOP_LISTS),$(foreach point,$(top_list_points_$(list)), \
	  $(BUILD)/top_$(point)/top_$(point) $(TOP_RUN) $(top_list_options_$(list)) --list \
	    > $(BUILD)/top_$(point)/names_$(list).txt \
	  || { cat $(BUILD)/top_$(point)/names_$(list).txt; echo "top-test-names: list $(list) fails at the $(point) point"; exit 1; }; \
	  echo "top-test-names: $(list) at the $(point) point, $$(wc -l < $(BUILD)/top_$(point)/names_$(list).txt) tests";))
