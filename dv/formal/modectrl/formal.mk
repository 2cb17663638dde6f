FORMAL_TARGETS += formal-modectrl

# a proof passes only when sby exits 0 with status PASS within the wall-clock limit
.PHONY: formal-modectrl
formal-modectrl:
	rm -rf $(BUILD)/formal/modectrl
	mkdir -p $(BUILD)/formal
	cd $(ROOT)/dv/formal/modectrl && timeout 300 sby -f -d $(BUILD)/formal/modectrl modectrl.sby > $(BUILD)/formal/modectrl.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/modectrl.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/modectrl/status
	@tail -1 $(BUILD)/formal/modectrl.log
