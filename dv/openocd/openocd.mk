OPENOCD_SOURCES = $(ROOT)/dv/openocd/main.cpp $(ROOT)/dv/openocd/remote_bitbang.cpp
# at -O0 the model compiled in 73 CPU seconds against 122, and the run took 9 against 2
MODEL_OPT_openocd_top = -O0
$(eval $(call model,openocd_top,bfs_top,$(addprefix $(ROOT)/,$(RTL_FILES)) $(OPENOCD_SOURCES),-CFLAGS -I$(ROOT)/dv/openocd))

TOP_TESTS += test-openocd
.PHONY: test-openocd
test-openocd: build-openocd_top
	python3 $(ROOT)/dv/openocd/authenticate.py --sim $(BUILD)/openocd_top/openocd_top --work $(BUILD)/openocd_top/run
