FORMAL_TARGETS += formal-keystream
FORMAL_KEYSTREAM_DIR = $(BUILD)/formal/keystream
FORMAL_KEYSTREAM_TASKS = counter fifo
.PHONY: formal-keystream

# unbounded, one task per engine; a time-out, a missing engine or any status but PASS fails it
formal-keystream:
	@command -v sby > /dev/null || { echo "formal-keystream: sby not found"; exit 1; }
	rm -rf $(FORMAL_KEYSTREAM_DIR)
	mkdir -p $(FORMAL_KEYSTREAM_DIR)
	cd dv/formal/keystream && timeout 600 sby -f --prefix $(FORMAL_KEYSTREAM_DIR)/keystream keystream.sby \
	  $(FORMAL_KEYSTREAM_TASKS) > $(FORMAL_KEYSTREAM_DIR)/sby.log 2>&1 \
	  || { tail -20 $(FORMAL_KEYSTREAM_DIR)/sby.log; exit 1; }
	@for task in $(FORMAL_KEYSTREAM_TASKS); do \
	  grep -q '^PASS' $(FORMAL_KEYSTREAM_DIR)/keystream_$$task/status \
	    || { echo "formal-keystream: $$task did not pass"; exit 1; }; \
	  echo "formal-keystream $$task: $$(cat $(FORMAL_KEYSTREAM_DIR)/keystream_$$task/status)"; \
	done
