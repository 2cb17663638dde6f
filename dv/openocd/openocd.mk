OPENOCD_SOURCES = $(ROOT)/dv/openocd/main.cpp $(ROOT)/dv/openocd/remote_bitbang.cpp
$(eval $(call model,openocd_top,bfs_top,$(addprefix $(ROOT)/,$(RTL_FILES)) $(OPENOCD_SOURCES),-CFLAGS -I$(ROOT)/dv/openocd))

TOP_TESTS += test-openocd
.PHONY: test-openocd
test-openocd: build-openocd_top
	python3 $(ROOT)/dv/openocd/authenticate.py --sim $(BUILD)/openocd_top/openocd_top --work $(BUILD)/openocd_top/run
