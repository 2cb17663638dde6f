ENCODE_MODEL_SOURCES = $(ROOT)/dv/model/scan_model.cpp $(ROOT)/dv/encode/encode.cpp
ENCODE_RTL_SOURCES = $(ROOT)/rtl/bfs_pkg.sv $(ROOT)/rtl/bfs_phase_shifter.sv $(ROOT)/rtl/bfs_decompressor.sv \
  $(ROOT)/dv/encode/bfs_decompressor_wrap.sv $(ROOT)/dv/encode/rtl_check.cpp $(ENCODE_MODEL_SOURCES)
ENCODE_RTL_FLAGS = -CFLAGS -I$(ROOT)/dv/model -CFLAGS -I$(ROOT)/dv/encode

# $(call encode_rtl,chains,channels,solved cubes)
define encode_rtl
	$(call verilate,encode_rtl_$(1)x$(2),bfs_decompressor_wrap,$(ENCODE_RTL_SOURCES),$(ENCODE_RTL_FLAGS) -GNUM_CHAINS=$(1) -GNUM_CHANNELS=$(2))
	$(BUILD)/encode_rtl_$(1)x$(2)/encode_rtl_$(1)x$(2) --chains $(1) --channels $(2) --cubes $(3) || touch $(BUILD)/encode/failed
endef

TOP_TESTS += measure-encodability
.PHONY: measure-encodability
measure-encodability:
	rm -rf $(BUILD)/encode
	mkdir -p $(BUILD)/encode
	g++ -O2 -std=c++17 -I$(ROOT)/dv/model $(ENCODE_MODEL_SOURCES) $(ROOT)/dv/encode/measure.cpp -o $(BUILD)/encode/encode_measure -lcrypto
	$(BUILD)/encode/encode_measure || touch $(BUILD)/encode/failed
	$(call encode_rtl,256,8,8)
	$(call encode_rtl,64,2,0)
	$(call encode_rtl,128,16,0)
	$(call encode_rtl,512,16,0)
	test ! -e $(BUILD)/encode/failed
