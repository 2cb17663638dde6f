FORMAL_TARGETS += formal-modectrl

# the proof must pass and every cover of the reach task be reached, within the wall-clock limit
.PHONY: formal-modectrl
formal-modectrl:
	rm -rf $(BUILD)/formal/modectrl
	mkdir -p $(BUILD)/formal/modectrl
	cd $(ROOT)/dv/formal/modectrl && timeout 300 sby -f --prefix $(BUILD)/formal/modectrl/modectrl modectrl.sby \
	  > $(BUILD)/formal/modectrl.log 2>&1 || { tail -20 $(BUILD)/formal/modectrl.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/modectrl/modectrl_proof/status
	grep -q '^PASS' $(BUILD)/formal/modectrl/modectrl_reach/status
	@grep DONE $(BUILD)/formal/modectrl.log
