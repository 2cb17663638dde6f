UNIT_TESTS += unit-keystream
KEYSTREAM_SOURCES = rtl/bfs_pkg.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv rtl/bfs_aes_arbiter.sv \
  rtl/bfs_cmac.sv rtl/bfs_butterfly.sv rtl/bfs_keystream.sv dv/unit/keystream/bfs_keystream_tb.sv \
  dv/unit/keystream/main.cpp
# chains and channels of each configuration
KEYSTREAM_CONFIGS = 256_8 64_2 128_4 512_16
KEYSTREAM_RUN = +verilator+rand+reset+2 +verilator+seed+5151

.PHONY: unit-keystream unit-keystream-build
unit-keystream:
	@status=0; \
	for config in $(KEYSTREAM_CONFIGS); do \
	  $(MAKE) --no-print-directory unit-keystream-build KEYSTREAM_CONFIG=$$config || { status=1; continue; }; \
	  $(BUILD)/unit_keystream_$$config/unit_keystream_$$config $(KEYSTREAM_RUN) || status=1; \
	done; \
	exit $$status

unit-keystream-build:
	$(call verilate,unit_keystream_$(KEYSTREAM_CONFIG),bfs_keystream_tb,$(KEYSTREAM_SOURCES),-GNUM_CHAINS=$(word 1,$(subst _, ,$(KEYSTREAM_CONFIG))) -GNUM_CHANNELS=$(word 2,$(subst _, ,$(KEYSTREAM_CONFIG))))
