# gate-level simulation of the synthesized netlist

include $(ROOT)/dv/gate/gate.mk

.PHONY: gate-level gate-reset gate-top gate-build-top gate-cell-models gate-probes

gate-level: gate-reset gate-top

gate-cell-models:
	@test -d $(GATE_CELL_DIR) || { echo "gate-level: missing $(GATE_CELL_DIR)"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do test -s $$model || { echo "gate-level: missing $$model"; exit 1; }; done
	@test $(words $(GATE_CELL_MODELS)) -ge 6 || { echo "gate-level: cell models incomplete"; exit 1; }
	@command -v $(POPPY) > /dev/null || { echo "gate-level: $(POPPY) not found"; exit 1; }

# $(call gate_reset_sim,folder,netlist): four states from X without timing, log in folder/reset.log
gate_reset_sim = cd $(1) && $(POPPY) sim -nospecify --timescale 1ns/1ps $(GATE_CELL_MODELS) $(2) \
  $(addprefix $(ROOT)/,$(GATE_RESET_SOURCES)) --top tb_gate_reset > reset.log 2>&1

# $(call gate_top_build,folder,netlist): the top-level harness around the netlist, in folder/obj/gate_top
gate_top_build = cd $(1) && $(POPPY) verilate --cc --exe --build -j $(JOBS) --assert -O2 \
  -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto" -Mdir obj --top-module tb_top $(TOP_FLAGS) $(GATE_TOP_DEFINES) \
  $(GATE_CELL_MODELS) $(2) $(addprefix $(ROOT)/,$(GATE_TOP_SOURCES)) -o gate_top > build.log 2>&1 \
  || (tail -40 $(1)/build.log; exit 1)

# a failed assertion exits 1, and the closing line of the testbench must appear
gate-reset: synth gate-cell-models
	mkdir -p $(GATE_DIR)
	$(call gate_reset_sim,$(GATE_DIR),$(GATE_NETLIST)); status=$$?; cat $(GATE_DIR)/reset.log; \
	  test $$status -eq 0 && grep -q '^gate reset: outputs checked' $(GATE_DIR)/reset.log

gate-build-top: synth gate-cell-models
	mkdir -p $(GATE_DIR)/top
	$(call gate_top_build,$(GATE_DIR)/top,$(GATE_NETLIST))

# the exit status gives the result, known failures included, and every named test must report a
# result
gate-top: gate-build-top
	cd $(GATE_DIR)/top && set -o pipefail && obj/gate_top $(TOP_RUN) $(addprefix --test ,$(GATE_TOP_TESTS)) \
	  | tee run.log
	@test $$(grep -cE '^(PASS|FAIL) ' $(GATE_DIR)/top/run.log) -eq $(words $(GATE_TOP_TESTS)) \
	  || { echo "gate-top: not every test of $(GATE_TOP_TESTS) ran"; exit 1; }

# each probe must build and then fail its check with the expected report
gate-probes: synth gate-cell-models
	mkdir -p $(GATE_PROBE_DIR)/reset $(GATE_PROBE_DIR)/top
	python3 dv/gate/plant.py --probe $(GATE_RESET_PROBE) --netlist $(GATE_NETLIST) \
	  --out $(GATE_PROBE_DIR)/reset/bfs_top.v
	$(call gate_reset_sim,$(GATE_PROBE_DIR)/reset,$(GATE_PROBE_DIR)/reset/bfs_top.v); status=$$?; \
	  grep -m 4 -A 1 '^ERROR' $(GATE_PROBE_DIR)/reset/reset.log; \
	  test $$status -ne 0 && grep -q '$(GATE_RESET_PROBE_MESSAGE)' $(GATE_PROBE_DIR)/reset/reset.log \
	  && echo "gate-probes: $(GATE_RESET_PROBE) caught by the reset testbench" \
	  || { echo "gate-probes: $(GATE_RESET_PROBE) not caught"; exit 1; }
	python3 dv/gate/plant.py --probe $(GATE_TOP_PROBE) --netlist $(GATE_NETLIST) \
	  --out $(GATE_PROBE_DIR)/top/bfs_top.v
	$(call gate_top_build,$(GATE_PROBE_DIR)/top,$(GATE_PROBE_DIR)/top/bfs_top.v)
	cd $(GATE_PROBE_DIR)/top && obj/gate_top $(TOP_RUN) $(addprefix --test ,$(GATE_TOP_TESTS)) > run.log 2>&1; \
	  status=$$?; grep -m 4 '$(GATE_TOP_PROBE_MESSAGE)' run.log; grep '^FAIL ' run.log; \
	  test $$status -ne 0 && grep -q '$(GATE_TOP_PROBE_MESSAGE)' run.log \
	  && echo "gate-probes: $(GATE_TOP_PROBE) caught by the top-level harness" \
	  || { echo "gate-probes: $(GATE_TOP_PROBE) not caught"; exit 1; }
