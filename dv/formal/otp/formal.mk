FORMAL_TARGETS += formal-otp

# the proof must pass and every cover of the reach task be reached, within the wall-clock limit
.PHONY: formal-otp
formal-otp:
	rm -rf $(BUILD)/formal/otp
	mkdir -p $(BUILD)/formal/otp
	cd $(ROOT)/dv/formal/otp && timeout 300 sby -f --prefix $(BUILD)/formal/otp/otp otp.sby \
	  > $(BUILD)/formal/otp.log 2>&1 || { tail -20 $(BUILD)/formal/otp.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/otp/otp_proof/status
	grep -q '^PASS' $(BUILD)/formal/otp/otp_reach/status
	@grep DONE $(BUILD)/formal/otp.log
