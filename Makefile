# Bafoussam-LBIST build and test entry points

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

RTL_FILES = $(shell sed -e 's/\#.*//' -e '/^\s*$$/d' rtl/bfs_top.f)

# a mutant copy takes the simulator runtime and the test vectors from this folder
SHARED ?= $(BUILD)

# compiler cache, shared by every model of the checkout and of its mutant copies
CCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(SHARED)/ccache
export CCACHE_BASEDIR := $(ROOT)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
# precompiled headers take about 12 MB each in the cache, so it is bounded
export CCACHE_MAXSIZE ?= 3G

VERILATOR_OPTIONS = --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O2 \
  -CFLAGS -std=c++17 -LDFLAGS -lcrypto $(COVERAGE_OPTIONS)

# Every model counts line, branch and cover points, and each model writes its counts to
# $(BUILD)/<name>/coverage when it is deleted, with the cover points once more per instance in
# its instances/ folder. COVERAGE= builds models without them.
COVERAGE ?= 1
COVERAGE_OPTIONS = $(if $(COVERAGE),--coverage-line --coverage-user)
COVERAGE_GLUE = $(if $(COVERAGE),$(ROOT)/dv/coverage/coverage.vlt -LDFLAGS -Wl$(comma)--wrap=_ZN13VerilatedSymsD2Ev)
comma := ,

# Every model answers the assertion-control queries of its assertions from a cache, and drops
# the cache on each control call (dv/sim/assert_control.cpp).
ASSERT_WRAPS = _ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh _ZN16VerilatedContext8assertOnEb \
  _ZN16VerilatedContext11assertOnSetEhh _ZN16VerilatedContext13assertOnClearEhh _ZN16VerilatedContext9assertCtlEjhh \
  _ZN16VerilatedContext16assertCtlsLockedEb
ASSERT_GLUE = $(foreach symbol,$(ASSERT_WRAPS),-LDFLAGS -Wl$(comma)--wrap=$(symbol))

# the coverage writer and the assertion cache, built with the shared runtime below
GLUE_SOURCES = $(if $(COVERAGE),$(ROOT)/dv/coverage/coverage_dump.cpp) $(ROOT)/dv/sim/assert_control.cpp

# Most models run for seconds, so their compile time counts most and they are compiled at -O1. A
# model with long runs sets MODEL_OPT_<name>, and so does a large model whose runs take only a few
# seconds even without optimization (-O0). Code that runs once at start-up is not optimized.
model_optimization = $(or $(MODEL_OPT_$(1)),-O1)

# The runtime library of the simulator, coverage writer included, is compiled once and linked into
# every model, and so are the two objects of the link wraps, which depend on no model. A model with
# tracing, timing or SystemC needs a runtime of its own and compiles them all itself.
RUNTIME_DIR = $(SHARED)/simulator_runtime$(if $(COVERAGE),,_no_coverage)
RUNTIME_LIB = $(RUNTIME_DIR)/libverilated.a
RUNTIME_GLUE = $(RUNTIME_DIR)/coverage_dump.o $(RUNTIME_DIR)/assert_control.o
own_runtime = $(filter --trace% --timing --sc,$(1))

# Those models also share one precompiled header of the simulator's own headers per optimization
# level (O0 for the start-up code), built with the runtime. The two headers that each model would
# precompile for itself took about 15 CPU seconds, more than most unit models take to compile, and
# a model's own headers are small beside the simulator's. A model whose flags differ from the
# header's does not compile, because there is no plain header to fall back on, so models built
# without coverage take a runtime folder of their own.
RUNTIME_PCH = $(RUNTIME_DIR)/verilated_pch.h
RUNTIME_PCH_LEVELS = O0 O1 O2
RUNTIME_FILES = $(RUNTIME_LIB) $(RUNTIME_GLUE) $(foreach level,$(RUNTIME_PCH_LEVELS),$(RUNTIME_PCH).$(level).gch)
pch_level = $(or $(subst -,,$(1)),O0)
runtime_flags = $(if $(call own_runtime,$(1)),,VM_GLOBAL_FAST= VM_GLOBAL_SLOW= \
  USER_LDLIBS="$(addprefix $(RUNTIME_DIR)/,$(notdir $(GLUE_SOURCES:.cpp=.o))) $(RUNTIME_LIB)" \
  $(if $(filter $(call pch_level,$(3)),$(RUNTIME_PCH_LEVELS)), \
  -o V$(2)__pch.h.fast.gch -o V$(2)__pch.h.slow.gch VK_PCH_I_SLOW="-include $(RUNTIME_PCH).O0" \
  VK_PCH_I_FAST="-include $(RUNTIME_PCH).$(call pch_level,$(3))"))

# C++ compiles share the jobs of the calling make, or take JOBS when it runs alone
model_jobs = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
# Each generated file is compiled on its own, so the long start-up code that inserts the coverage
# points is compiled without optimization; in one file with the rest it took minutes at -O1.
model_make = +$(MAKE) --no-print-directory -C $(BUILD)/$(1) -f V$(2).mk OBJCACHE=$(CCACHE) $(model_jobs) \
  OPT_FAST=$(call model_optimization,$(1)) OPT_SLOW= OPT_GLOBAL=-O2 VM_PARALLEL_BUILDS=1 \
  $(call runtime_flags,$(3),$(2),$(call model_optimization,$(1)))

# Verilator build of a C++ harness: $(call verilate,name,top,sources,extra flags). The first
# build to need the runtime library compiles it under the lock while the others wait.
# A model with a runtime of its own precompiles its own two headers, which take about 160 MB, so
# they are deleted once it is linked.
define verilate
	mkdir -p $(BUILD)/$(1) $(RUNTIME_DIR)
	rm -rf $(BUILD)/$(1)/coverage
	$(VERILATOR) --cc --exe $(VERILATOR_OPTIONS) -Mdir $(BUILD)/$(1) --top-module $(2) $(4) $(3) $(COVERAGE_GLUE) $(ASSERT_GLUE) \
	  $(if $(call own_runtime,$(4)),$(GLUE_SOURCES)) -o $(1) \
	  > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
	flock $(RUNTIME_DIR)/lock $(MAKE) --no-print-directory $(RUNTIME_FILES) >> $(BUILD)/$(1)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
	$(call model_make,$(1),$(2),$(4)) >> $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
	rm -f $(BUILD)/$(1)/*.gch
endef

# $(call model,name,top,sources,extra flags) defines build-<name>, which leaves $(BUILD)/<name>/<name>
define model
MODELS += $(1)
.PHONY: build-$(1)
build-$(1):
	$$(call verilate,$(1),$(2),$(3),$(4))
endef

# $(call vectors,name,generator,arguments,group) defines $(SHARED)/vectors/<name>.txt. The files of
# one group (unit when none is named) are written by one process of dv/vectors.py.
define vectors
VECTOR_FILES += $$(SHARED)/vectors/$(1).txt
VECTOR_GROUPS += $(or $(4),unit)
vector_files_$(or $(4),unit) += $$(SHARED)/vectors/$(1).txt
vector_generators_$(or $(4),unit) += $(2)
vector_jobs_$(or $(4),unit) += --job '$(2) $(strip $(3)) --out $$(SHARED)/vectors/$(1).txt'
endef

define vector_group
$$(vector_files_$(1)) &: $$(sort $$(vector_generators_$(1))) dv/vectors.py
	mkdir -p $$(SHARED)/vectors
	python3 dv/vectors.py $$(vector_jobs_$(1))
endef

# The precompiled headers come from the model of an empty module, so their flags equal a model's
ifeq ($(SHARED),$(BUILD))
$(RUNTIME_FILES) &: dv/coverage/coverage_dump.cpp dv/sim/assert_control.cpp
	mkdir -p $(RUNTIME_DIR)
	+work=$$(mktemp -d $(RUNTIME_DIR)/work.XXXXXX) && cd $$work && \
	printf 'module bfs_runtime;\nendmodule\n' > bfs_runtime.sv && \
	$(VERILATOR) --cc $(VERILATOR_OPTIONS) $(if $(COVERAGE),--coverage-line) -Mdir . bfs_runtime.sv \
	  $(ROOT)/dv/coverage/coverage_dump.cpp $(ROOT)/dv/sim/assert_control.cpp > build.log 2>&1 && \
	$(MAKE) --no-print-directory -f Vbfs_runtime.mk OBJCACHE=$(CCACHE) $(model_jobs) OPT_GLOBAL=-O2 OPT_FAST=-O2 \
	  verilated.o verilated_threads.o verilated_cov.o verilated_covergroup.o coverage_dump.o assert_control.o \
	  >> build.log 2>&1 && \
	printf '#include "verilated.h"\n#include "verilated_cov.h"\n#include "verilated_covergroup.h"\n' > $(RUNTIME_PCH) && \
	for level in $(RUNTIME_PCH_LEVELS); do \
	  $(MAKE) --no-print-directory -f Vbfs_runtime.mk OPT_FAST=$$(test $$level = O0 || echo -$$level) \
	    $(RUNTIME_PCH).fast.gch >> build.log 2>&1 && \
	  mv $(RUNTIME_PCH).fast.gch $(RUNTIME_PCH).$$level.gch || { tail -40 build.log; exit 1; }; \
	done && \
	rm -f $(RUNTIME_PCH).fast.d && \
	ar rcs libverilated.a verilated.o verilated_threads.o verilated_cov.o verilated_covergroup.o && \
	mv coverage_dump.o assert_control.o $(RUNTIME_DIR) && \
	mv libverilated.a $(RUNTIME_LIB) && \
	cd .. && rm -rf $$work || { tail -40 $$work/build.log; exit 1; }
endif

# $(call sby_proof,name,tasks,seconds) runs dv/formal/<name>/<name>.sby within a wall-clock limit,
# and every task must end in PASS
define sby_proof
FORMAL_TARGETS += formal-$(1)
.PHONY: formal-$(1)
formal-$(1):
	@command -v sby > /dev/null || { echo "formal-$(1): sby not found"; exit 1; }
	rm -rf $$(BUILD)/formal/$(1)
	mkdir -p $$(BUILD)/formal/$(1)
	cd dv/formal/$(1) && timeout $(3) sby -f --prefix $$(BUILD)/formal/$(1)/$(1) $(1).sby $(2) \
	  > $$(BUILD)/formal/$(1)/sby.log 2>&1 || { tail -20 $$(BUILD)/formal/$(1)/sby.log; exit 1; }
	@for task in $(2); do \
	  grep -q '^PASS' $$(BUILD)/formal/$(1)/$(1)_$$$$task/status \
	    || { echo "formal-$(1): $$$$task did not pass"; exit 1; }; \
	  echo "formal-$(1) $$$$task: $$$$(cat $$(BUILD)/formal/$(1)/$(1)_$$$$task/status)"; \
	done
endef

MODELS :=
VECTOR_FILES :=
UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TARGETS :=

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/tb/power.mk
-include dv/encode/encode.mk
-include dv/puf/puf.mk
-include dv/openocd/openocd.mk
-include tools/*.mk
-include dv/faultsim/faultsim.mk
-include dv/mutants/equivalence.mk
-include dv/formal/*/formal.mk

ifeq ($(SHARED),$(BUILD))
$(foreach group,$(sort $(VECTOR_GROUPS)),$(eval $(call vector_group,$(group))))
endif

.PHONY: all lint test elab unit models mutants formal coverage clean
all: lint test elab

MUTANT_JOBS ?= 8
MUTANT_TIMEOUT ?= 900

lint:
	$(ROOT)/syn/lint.sh

unit: $(UNIT_TESTS)

models: $(addprefix build-,$(MODELS))

# Every proof of dv/formal, and an undecided proof, a time-out or a missing engine fails its target.
# The longest proofs are named first, because make starts ready jobs in that order. On two cores the
# proofs run beside the default top-level build, so these start at once instead of after the rest.
FORMAL_FIRST = formal-wspopen formal-transition formal-select formal-solver formal-repair formal-scanport formal-stagger
formal: $(foreach target,$(FORMAL_FIRST),$(filter $(target),$(FORMAL_TARGETS))) \
  $(filter-out $(FORMAL_FIRST),$(FORMAL_TARGETS))
	@test -n "$(FORMAL_TARGETS)" || { echo "formal: no proof found"; exit 1; }

# top-level tests first, as they hold the longest runs
test: $(TOP_TESTS) $(UNIT_TESTS)

# Make starts ready jobs in the order of its walk through the goals, so a long run that becomes
# ready in mid-walk waits for every job queued behind it. When the whole suite is asked for,
# the other models, the second simulator and the unit tests' vectors wait for the default
# top-level model, which feeds the longest runs and leaves the harness objects in the cache. The
# top-level vectors are written while that model builds, so its runs are ready when it is.
ifneq ($(filter all test coverage mutants,$(MAKECMDGOALS)),)
$(addprefix build-,$(filter-out top_default,$(MODELS))) $(vector_files_unit) top-second-sim: | build-top_default
endif

# Line and branch coverage of rtl/ and its cover points, merged over every model of the test runs,
# and the wrapper's cover points in every position of the core complex
COVERAGE_MIN_LINES = 90
COVERAGE_MIN_BRANCHES = 90
coverage: test
	@test -n "$(COVERAGE)" || { echo "coverage: models built without coverage"; exit 1; }
	python3 dv/coverage/report.py --out $(BUILD)/coverage --min-lines $(COVERAGE_MIN_LINES) \
	  --min-branches $(COVERAGE_MIN_BRANCHES) $(foreach name,$(MODELS),$(BUILD)/$(name)/coverage)

# The top-level tests that the second simulator runs: together they reach every concurrent
# assertion of rtl/ that any test of the default point reaches (make assertion-reach), and
# mbist_tap_abort_phases aims a TAP abort at an element end, which must land under both simulators.
# puf_enroll_time reaches the PUF units' assertions, puf_otp_errors the stop of the PUF reader, and
# puf_apb_abort_phases and puf_tap_abort_phases the PUF controller's and reader's rules for an
# aborted enrollment. wrapper_refused_cpu reaches the configuration error of refused wrapper codes
# and wrapper_chain_short the alarm of a failed instruction read-back, both in the mode controller.
# stagger_signatures runs the stagger rules of the capture sequencer and scan port that make
# formal-stagger proves, power_budget_refused_cpu a staggered entry flush and a budget refusal, and
# power_abort_second_core an abort inside a staggered capture with its staggered abort flush.
# nonce_repeat reaches the mode controller's kill of a live nonce by a new challenge, and
# puf_boot_returned the wrapper's secret capture rule, each the shortest test that does.
SECOND_SIM_TESTS = lifecycle_advance_otp_error repair_abort_held_program entropy_repeat run_tap_locked \
  response_overrun apb_protocol compressed_returned_level3 check_vector_in_flush repair_four_slots \
  mbist_fail_count_saturates mbist_trst_at_command advance_meets_level7 mbist_tap_abort_phases \
  apb_run_and_abort puf_enroll_time puf_otp_errors puf_apb_abort_phases puf_tap_abort_phases \
  wrapper_refused_cpu wrapper_chain_short stagger_signatures power_budget_refused_cpu power_abort_second_core \
  nonce_repeat puf_boot_returned
$(eval $(call top_list,second_sim,default,$$(addprefix --test ,$$(SECOND_SIM_TESTS))))

# Which top-level tests reach each concurrent assertion and cover point of rtl/, from a copy of the
# checkout with a cover point on each assertion's antecedent, and whether the tests of the second
# simulator reach them all. Each one that they miss needs its reason in dv/coverage/reach_misses.txt.
# The PUF session tests of the default point run outside --test-all, so they are named.
.PHONY: assertion-reach
assertion-reach: $(RUNTIME_LIB) $(VECTOR_FILES)
	+python3 dv/coverage/assertion_reach.py --work $(BUILD)/assertion_reach --shared $(SHARED) \
	  --run "$(TOP_RUN)" --subset "$(SECOND_SIM_TESTS)" --named "$(filter-out --test,$(TOP_PUF_DEFAULT_TESTS))" \
	  --misses dv/coverage/reach_misses.txt

# Each deliberate test bug of dv/mutants/mutants.rst against its own test, on copies of HEAD.
# The unit models are built first, so the copies find their unchanged objects in the cache.
mutants: $(VECTOR_FILES) $(addprefix build-,$(filter unit_%,$(MODELS)))
	+python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants \
	  --shared $(SHARED)

clean:
	rm -rf $(BUILD)
