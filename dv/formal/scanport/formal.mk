FORMAL_TARGETS += formal-scanport
FORMAL_SCANPORT_DIR = $(BUILD)/formal/scanport
FORMAL_SCANPORT_TASKS = closed flush
.PHONY: formal-scanport

# unbounded, one task per group of properties; a time-out, a missing engine or any status but
# PASS fails it
formal-scanport:
	@command -v sby > /dev/null || { echo "formal-scanport: sby not found"; exit 1; }
	rm -rf $(FORMAL_SCANPORT_DIR)
	mkdir -p $(FORMAL_SCANPORT_DIR)
	cd dv/formal/scanport && timeout 1800 sby -f --prefix $(FORMAL_SCANPORT_DIR)/scanport scanport.sby \
	  $(FORMAL_SCANPORT_TASKS) > $(FORMAL_SCANPORT_DIR)/sby.log 2>&1 \
	  || { tail -20 $(FORMAL_SCANPORT_DIR)/sby.log; exit 1; }
	@for task in $(FORMAL_SCANPORT_TASKS); do \
	  grep -q '^PASS' $(FORMAL_SCANPORT_DIR)/scanport_$$task/status \
	    || { echo "formal-scanport: $$task did not pass"; exit 1; }; \
	  echo "formal-scanport $$task: $$(cat $(FORMAL_SCANPORT_DIR)/scanport_$$task/status)"; \
	done
