# Line and branch coverage of the RTL and the testbench's cover points, measured in Verilator

COV_DIR := build/coverage
COV_JOBS ?= $(shell nproc)
COV_THRESHOLD ?= 90
COV_SCRIPT := dv/coverage/coverage.py
COV_CONFIG := dv/coverage/coverage.vlt
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_DPI := $(COV_DIR)/libmms_dpi.so
COV_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
COV_SOURCES := $(wildcard rtl/*.v rtl/lib/*.v rtl/include/*.vh rtl/*.f dv/checkers/*) $(COV_CONFIG) \
  dv/coverage/rules.mk dv/coverage/build.mk
COV_TOP_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/tb/model/*)
COV_TOP := $(COV_DIR)/top/mms_tb
COV_CRC := $(COV_DIR)/crc/tb_mms_crc
COV_ASM := $(COV_DIR)/asm/tb_mms_asm
CRC_SEED ?= 1
ASM_SEEDS ?= 1 2 3

CLEAN_DIRS += $(COV_DIR)

# Assertions stay on, as in every other test run
COV_VERILATE = verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style $(COV_CONFIG) \
  -LDFLAGS "$(CURDIR)/$(COV_DPI) -Wl,-rpath,$(CURDIR)/$(COV_DIR) -lz"

$(COV_DPI): $(wildcard dv/tb/dpi/*.c) sw/include/mms_rx_regs.h
	@mkdir -p $(COV_DIR)
	gcc -O2 -fPIC -shared -I$(COV_VLTSTD) -Isw/include -o $@ $(wildcard dv/tb/dpi/*.c) -lz

# $(call cov_build,FOLDER,TOP,FILELIST,SLOW_MODULE): verilate, then compile in parallel,
# with SLOW_MODULE's own code at -O0
define cov_build
	rm -rf $(1)
	$(COV_VERILATE) --top-module $(2) -f $(3) --Mdir $(1) -o $(2)
	$(MAKE) --no-print-directory -C $(1) -j$(COV_JOBS) -f $(CURDIR)/dv/coverage/build.mk \
	  VM_PREFIX=V$(2) COV_SLOW_MODULE=$(4) > $(1).log 2>&1 || { tail -n 30 $(1).log; exit 1; }
endef

$(COV_TOP): $(COV_DPI) $(COV_SOURCES) $(COV_TOP_SOURCES)
	$(call cov_build,$(COV_DIR)/top,mms_tb,dv/tb/top.f,mms_tb)

$(COV_CRC): $(COV_DPI) $(COV_SOURCES) $(wildcard dv/unit/crc/*)
	$(call cov_build,$(COV_DIR)/crc,tb_mms_crc,dv/unit/crc/crc.f,)

$(COV_ASM): $(COV_DPI) $(COV_SOURCES) $(wildcard dv/unit/asm/*)
	$(call cov_build,$(COV_DIR)/asm,tb_mms_asm,dv/unit/asm/asm.f,)

.PHONY: coverage coverage-build
coverage-build: $(COV_TOP) $(COV_CRC) $(COV_ASM)

# Every top-level run listed in dv/tb/rules.mk, and the unit tests with the seeds
# their own targets use. A failed run, a total below the threshold, or a cover-point
# bin that is not hit and not left out with a reason fails.
coverage: coverage-build
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs
	@status=0; \
	python3 $(COV_SCRIPT) run --top $(COV_TOP) --rules dv/tb/rules.mk --out $(COV_DIR) \
	  --jobs $(COV_JOBS) --timeout $(TEST_TIMEOUT) --known-fail "$(KNOWN_FAIL)" \
	  --unit crc:test-crc:$(COV_CRC):+verilator+seed+$(CRC_SEED) \
	  $(foreach seed,$(ASM_SEEDS),--unit asm-$(seed):test-asm:$(COV_ASM):+seed=$(seed):+verilator+seed+$(seed)) \
	  || status=1; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat || status=1; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > /dev/null || status=1; \
	python3 $(COV_SCRIPT) report --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --threshold $(COV_THRESHOLD) | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	exit $$status
