ENCODE_MODEL_SOURCES = $(ROOT)/dv/model/scan_model.cpp $(ROOT)/dv/encode/encode.cpp
ENCODE_RTL_SOURCES = $(ROOT)/rtl/bfs_pkg.sv $(ROOT)/rtl/bfs_phase_shifter.sv $(ROOT)/rtl/bfs_decompressor.sv \
  $(ROOT)/dv/encode/bfs_decompressor_wrap.sv $(ROOT)/dv/encode/rtl_check.cpp $(ENCODE_MODEL_SOURCES)
ENCODE_RTL_FLAGS = -CFLAGS -I$(ROOT)/dv/model -CFLAGS -I$(ROOT)/dv/encode

# chains x channels of each RTL check, and the cubes it solves
ENCODE_POINTS = 256x8 64x2 128x16 512x16
encode_cubes_256x8 = 8
encode_cubes_64x2 = 0
encode_cubes_128x16 = 0
encode_cubes_512x16 = 0
encode_chains = $(word 1,$(subst x, ,$(1)))
encode_channels = $(word 2,$(subst x, ,$(1)))
$(foreach point,$(ENCODE_POINTS),$(eval $(call model,encode_rtl_$(point),bfs_decompressor_wrap,$$(ENCODE_RTL_SOURCES),\
  $(ENCODE_RTL_FLAGS) -GNUM_CHAINS=$(call encode_chains,$(point)) -GNUM_CHANNELS=$(call encode_channels,$(point)))))

TOP_TESTS += measure-encodability
.PHONY: measure-encodability encode-measure $(addprefix encode-rtl-,$(ENCODE_POINTS))
measure-encodability: encode-measure $(addprefix encode-rtl-,$(ENCODE_POINTS))

encode-measure:
	mkdir -p $(BUILD)/encode
	g++ -O2 -std=c++17 -I$(ROOT)/dv/model $(ENCODE_MODEL_SOURCES) $(ROOT)/dv/encode/measure.cpp -o $(BUILD)/encode/encode_measure -lcrypto
	$(BUILD)/encode/encode_measure

$(addprefix encode-rtl-,$(ENCODE_POINTS)): encode-rtl-%: build-encode_rtl_%
	$(BUILD)/encode_rtl_$*/encode_rtl_$* --chains $(call encode_chains,$*) --channels $(call encode_channels,$*) \
	  --cubes $(encode_cubes_$*)
