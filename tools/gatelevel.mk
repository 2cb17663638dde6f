# gate-level simulation of the synthesized netlist

include $(ROOT)/dv/gate/gate.mk

.PHONY: gate-level gate-reset gate-top gate-build-top gate-cell-models

gate-level: gate-reset gate-top

gate-cell-models:
	@test -d $(GATE_CELL_DIR) || { echo "gate-level: missing $(GATE_CELL_DIR)"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do test -s $$model || { echo "gate-level: missing $$model"; exit 1; }; done
	@test $(words $(GATE_CELL_MODELS)) -ge 6 || { echo "gate-level: cell models incomplete"; exit 1; }

# four-state run from X without timing: a failed assertion exits 1, and the closing line must appear
gate-reset: synth gate-cell-models
	@command -v $(POPPY) > /dev/null || (echo "gate-reset: $(POPPY) not found"; exit 1)
	mkdir -p $(GATE_DIR)
	cd $(GATE_DIR) && $(POPPY) sim -nospecify --timescale 1ns/1ps $(GATE_CELL_MODELS) $(GATE_NETLIST) \
	  $(addprefix $(ROOT)/,$(GATE_RESET_SOURCES)) --top tb_gate_reset > reset.log 2>&1; status=$$?; \
	  cat reset.log; test $$status -eq 0 && grep -q '^gate reset: outputs checked' reset.log

# the top-level harness around the netlist in the second simulator
gate-build-top: synth gate-cell-models
	@command -v $(POPPY) > /dev/null || (echo "gate-top: $(POPPY) not found"; exit 1)
	mkdir -p $(GATE_DIR)/top
	cd $(GATE_DIR)/top && $(POPPY) verilate --cc --exe --build -j $(JOBS) --assert -O2 \
	  -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto" -Mdir obj --top-module tb_top $(TOP_FLAGS) $(GATE_TOP_DEFINES) \
	  $(GATE_CELL_MODELS) $(GATE_NETLIST) $(addprefix $(ROOT)/,$(GATE_TOP_SOURCES)) -o gate_top > build.log 2>&1 \
	  || (tail -40 build.log; exit 1)

# every named test must report a pass, since the harness skips a name it does not know
gate-top: gate-build-top
	cd $(GATE_DIR)/top && set -o pipefail && obj/gate_top $(TOP_RUN) $(addprefix --test ,$(GATE_TOP_TESTS)) \
	  | tee run.log
	@test $$(grep -c '^PASS ' $(GATE_DIR)/top/run.log) -eq $(words $(GATE_TOP_TESTS)) \
	  || { echo "gate-top: not every test of $(GATE_TOP_TESTS) passed"; exit 1; }
