FORMAL_TARGETS += formal-crossing

# both proofs must pass and every cover of the reach task be reached, within the wall-clock limit
.PHONY: formal-crossing
formal-crossing:
	rm -rf $(BUILD)/formal/crossing
	mkdir -p $(BUILD)/formal/crossing
	cd $(ROOT)/dv/formal/crossing && timeout 300 sby -f --prefix $(BUILD)/formal/crossing/crossing crossing.sby \
	  > $(BUILD)/formal/crossing.log 2>&1 || { tail -20 $(BUILD)/formal/crossing.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/crossing/crossing_order/status
	grep -q '^PASS' $(BUILD)/formal/crossing/crossing_delivery/status
	grep -q '^PASS' $(BUILD)/formal/crossing/crossing_reach/status
	@grep DONE $(BUILD)/formal/crossing.log
