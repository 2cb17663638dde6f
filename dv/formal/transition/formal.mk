FORMAL_TARGETS += formal-transition
FORMAL_TRANSITION_DIR = $(BUILD)/formal/transition
.PHONY: formal-transition

# unbounded; a time-out, a missing engine or any status but PASS fails the target
formal-transition:
	@command -v sby > /dev/null || { echo "formal-transition: sby not found"; exit 1; }
	rm -rf $(FORMAL_TRANSITION_DIR)
	mkdir -p $(dir $(FORMAL_TRANSITION_DIR))
	cd dv/formal/transition && timeout 1200 sby -f -d $(FORMAL_TRANSITION_DIR) transition.sby \
	  > $(FORMAL_TRANSITION_DIR).log 2>&1 || { tail -20 $(FORMAL_TRANSITION_DIR).log; exit 1; }
	@grep -q '^PASS' $(FORMAL_TRANSITION_DIR)/status || { tail -20 $(FORMAL_TRANSITION_DIR).log; exit 1; }
	@echo "formal-transition: $$(cat $(FORMAL_TRANSITION_DIR)/status)"
