UNIT_TESTS += unit-keystream
KEYSTREAM_SOURCES = rtl/bfs_pkg.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv rtl/bfs_aes_arbiter.sv \
  rtl/bfs_cmac.sv rtl/bfs_butterfly.sv rtl/bfs_keystream.sv dv/unit/keystream/bfs_keystream_tb.sv \
  dv/unit/keystream/main.cpp
# chains and channels of each configuration
KEYSTREAM_CONFIGS = 256_8 64_2 128_4 512_16
KEYSTREAM_RUN = +verilator+rand+reset+2 +verilator+seed+5151
# At -O0 the 512-chain model compiled in 78 CPU seconds against 150 and ran in 21 against 5, and the
# 256-chain model took 35 and 6 against 53 and 3
MODEL_OPT_unit_keystream_512_16 = -O0
MODEL_OPT_unit_keystream_256_8 = -O0
# the 128-chain model took 17 and 4 against 28 and 2
MODEL_OPT_unit_keystream_128_4 = -O0
$(foreach config,$(KEYSTREAM_CONFIGS),$(eval $(call model,unit_keystream_$(config),bfs_keystream_tb,\
  $$(KEYSTREAM_SOURCES),-GNUM_CHAINS=$(word 1,$(subst _, ,$(config))) \
  -GNUM_CHANNELS=$(word 2,$(subst _, ,$(config))))))

.PHONY: unit-keystream $(addprefix unit-keystream-,$(KEYSTREAM_CONFIGS))
unit-keystream: $(addprefix unit-keystream-,$(KEYSTREAM_CONFIGS))
$(addprefix unit-keystream-,$(KEYSTREAM_CONFIGS)): unit-keystream-%: build-unit_keystream_%
	$(BUILD)/unit_keystream_$*/unit_keystream_$* $(KEYSTREAM_RUN)
