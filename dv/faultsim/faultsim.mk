# stuck-at coverage of the synthesized core 0 of the complex, in its wrapper, under the patterns of a top-level LBIST run
FAULTSIM_DIR = $(BUILD)/faultsim
# kyupy 0.0.6 wants Python 3.12 or 3.13
FAULTSIM_PYTHON ?= /usr/bin/python3
FAULTSIM_PATTERNS = 4096

$(FAULTSIM_DIR)/venv/installed: dv/faultsim/requirements.txt
	mkdir -p $(FAULTSIM_DIR)
	$(FAULTSIM_PYTHON) -m venv $(FAULTSIM_DIR)/venv
	$(FAULTSIM_DIR)/venv/bin/pip install -q -r dv/faultsim/requirements.txt
	touch $@

.PHONY: measure-stuck-at
measure-stuck-at: $(FAULTSIM_DIR)/venv/installed $(CORE_NETLIST) top-build-default
	@test -n "$(CORE_NETLIST)" || (echo "measure-stuck-at: no rule for the core netlist"; exit 1)
	$(BUILD)/top_default/top_default $(TOP_RUN) --dump-lbist $(FAULTSIM_DIR)/lbist_run.txt
	NUMBA_CACHE_DIR=$(FAULTSIM_DIR)/numba $(FAULTSIM_DIR)/venv/bin/python dv/faultsim/stuck_at.py --netlist $(CORE_NETLIST) --liberty $(SYNTH_LIBS) \
	  --patterns $(FAULTSIM_DIR)/lbist_run.txt --count $(FAULTSIM_PATTERNS) --undetected $(FAULTSIM_DIR)/undetected.txt

# The same measurement on patterns of a schedule of one core per seed with stagger, where seed 0
# runs core 0 alone, so that core 0's patterns are those of its own seed.
.PHONY: measure-stuck-at-one-core
measure-stuck-at-one-core: $(FAULTSIM_DIR)/venv/installed $(CORE_NETLIST) top-build-default
	@test -n "$(CORE_NETLIST)" || (echo "measure-stuck-at-one-core: no rule for the core netlist"; exit 1)
	$(BUILD)/top_default/top_default $(TOP_RUN) --dump-lbist-one-core $(FAULTSIM_DIR)/lbist_one_core.txt
	NUMBA_CACHE_DIR=$(FAULTSIM_DIR)/numba $(FAULTSIM_DIR)/venv/bin/python dv/faultsim/stuck_at.py --netlist $(CORE_NETLIST) --liberty $(SYNTH_LIBS) \
	  --patterns $(FAULTSIM_DIR)/lbist_one_core.txt --count $(FAULTSIM_PATTERNS) --undetected $(FAULTSIM_DIR)/undetected_one_core.txt
