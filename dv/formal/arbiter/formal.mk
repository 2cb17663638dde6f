FORMAL_TARGETS += formal-arbiter

# a proof passes only when sby exits 0 with status PASS within the wall-clock limit
.PHONY: formal-arbiter
formal-arbiter:
	rm -rf $(BUILD)/formal/arbiter
	mkdir -p $(BUILD)/formal
	cd $(ROOT)/dv/formal/arbiter && timeout 300 sby -f -d $(BUILD)/formal/arbiter arbiter.sby > $(BUILD)/formal/arbiter.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/arbiter.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/arbiter/status
	@tail -1 $(BUILD)/formal/arbiter.log
