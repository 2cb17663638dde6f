# Bafoussam-LBIST build and test entry points

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

RTL_FILES = $(shell sed -e 's/\#.*//' -e '/^\s*$$/d' rtl/bfs_top.f)

# verilator build of a C++ harness: $(call verilate,name,top,sources,extra flags)
VERILATOR_COMMON = --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto"
define verilate
	mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_COMMON) -Mdir $(BUILD)/$(1) --top-module $(2) $(4) $(3) -o $(1) > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
endef

UNIT_TESTS :=
TOP_TESTS :=

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/encode/encode.mk
-include dv/openocd/openocd.mk
-include tools/tools.mk
-include dv/faultsim/faultsim.mk

.PHONY: all lint test elab unit mutants clean
all: lint test elab

MUTANT_JOBS ?= 6
MUTANT_TIMEOUT ?= 900

lint:
	$(ROOT)/syn/lint.sh

unit: $(UNIT_TESTS)

test: unit $(TOP_TESTS)

# each deliberate test bug of dv/mutants/mutants.rst against its own test, on copies of HEAD
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
