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
