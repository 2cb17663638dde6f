OPENOCD_SOURCES = $(ROOT)/dv/openocd/main.cpp $(ROOT)/dv/openocd/remote_bitbang.cpp

TOP_TESTS += test-openocd
.PHONY: test-openocd
test-openocd:
	$(call verilate,openocd_top,bfs_top,$(addprefix $(ROOT)/,$(RTL_FILES)) $(OPENOCD_SOURCES),-CFLAGS -I$(ROOT)/dv/openocd)
	python3 $(ROOT)/dv/openocd/authenticate.py --sim $(BUILD)/openocd_top/openocd_top --work $(BUILD)/openocd_top/run
