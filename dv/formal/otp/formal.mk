FORMAL_TARGETS += formal-otp

# a proof passes only when sby exits 0 with status PASS within the wall-clock limit
.PHONY: formal-otp
formal-otp:
	rm -rf $(BUILD)/formal/otp
	mkdir -p $(BUILD)/formal
	cd $(ROOT)/dv/formal/otp && timeout 300 sby -f -d $(BUILD)/formal/otp otp.sby > $(BUILD)/formal/otp.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/otp.log; exit 1; }
	grep -q '^PASS' $(BUILD)/formal/otp/status
	@tail -1 $(BUILD)/formal/otp.log
