# mms_crc unit test

CRC_UNIT_DIR := dv/unit/crc
CRC_BUILD_DIR := build/crc
CRC_DPI_LIB := $(CRC_BUILD_DIR)/libmms_dpi.so
CRC_SEED ?= 1
CRC_SVDPI_DIR := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

$(CRC_DPI_LIB): dv/tb/dpi/mms_crc_dpi.c
	mkdir -p $(CRC_BUILD_DIR)
	gcc -O2 -fPIC -shared -I$(CRC_SVDPI_DIR) -o $@ $< -lz

TESTS += test-crc

.PHONY: test-crc
test-crc: $(CRC_DPI_LIB)
	$(call sim_run,$(CRC_UNIT_DIR)/crc.f,tb_mms_crc,$(CRC_SEED),$(CRC_DPI_LIB),)
