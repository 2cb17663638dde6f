FORMAL_TARGETS += formal-solver

SOLVER_FORMAL_DIR = $(BUILD)/formal/solver
SOLVER_FORMAL_TASKS = t2 t4
SOLVER_FORMAL_TIMEOUT ?= 600

# each task must end in PASS; a time-out, an undecided proof or a missing engine fails
.PHONY: formal-solver
formal-solver:
	mkdir -p $(SOLVER_FORMAL_DIR)
	for task in $(SOLVER_FORMAL_TASKS); do \
	  (cd dv/formal/solver && timeout $(SOLVER_FORMAL_TIMEOUT) sby -f -d $(SOLVER_FORMAL_DIR)/$$task solver.sby $$task) \
	    > $(SOLVER_FORMAL_DIR)/$$task.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $(SOLVER_FORMAL_DIR)/$$task.log; then \
	    tail -20 $(SOLVER_FORMAL_DIR)/$$task.log; echo "formal-solver $$task failed (exit $$status)"; exit 1; \
	  fi; \
	  grep "successful proof\|Elapsed clock time" $(SOLVER_FORMAL_DIR)/$$task.log; \
	done
