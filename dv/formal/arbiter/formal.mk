FORMAL_TARGETS += formal-arbiter

# the proof must pass and every cover of the reach task be reached, within the wall-clock limit
.PHONY: formal-arbiter
formal-arbiter:
	rm -rf $(BUILD)/formal/arbiter
	mkdir -p $(BUILD)/formal/arbiter
	cd $(ROOT)/dv/formal/arbiter && timeout 300 sby -f --prefix $(BUILD)/formal/arbiter/arbiter arbiter.sby \
	  > $(BUILD)/formal/arbiter.log 2>&1 || { tail -20 $(BUILD)/formal/arbiter.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/arbiter/arbiter_proof/status
	grep -q '^PASS' $(BUILD)/formal/arbiter/arbiter_reach/status
	@grep DONE $(BUILD)/formal/arbiter.log
