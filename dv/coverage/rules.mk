# Line and branch coverage of the three blocks' RTL and the testbenches' cover points, measured in Verilator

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
COV_TOP_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/tb/model/* dv/common/*.sv)
COV_TOP := $(COV_DIR)/top/mms_tb
COV_CRC := $(COV_DIR)/crc/tb_mms_crc
COV_ASM := $(COV_DIR)/asm/tb_mms_asm
COV_TXTB := $(COV_DIR)/txtb/mms_txtb
COV_TXLB := $(COV_DIR)/txlb/mms_txlb
COV_TX_COVER := dv/tx/mms_txtb_cover.sv
COV_TX_SOURCES := $(wildcard dv/tx/*.sv dv/tx/*.svh dv/tx/*.f dv/tx/model/* dv/tb/dpi/*.c dv/common/*.sv)
COV_TXLB_SOURCES := $(wildcard dv/tx/loopback/*.sv dv/tx/loopback/*.f dv/tb/*.sv dv/tb/*.svh)
COV_FRTB := $(COV_DIR)/frtb/mms_frtb
COV_FR_COVER := dv/frer/mms_frtb_cover.sv
COV_FR_SOURCES := $(wildcard dv/frer/*.sv dv/frer/*.svh dv/frer/*.f dv/frer/model/* dv/common/*.sv)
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

# $(call cov_build,FOLDER,TOP,FILELIST,SLOW_MODULE[,MORE_ARGUMENTS[,COMPILE_SETTINGS]]): verilate,
# then compile in parallel, with SLOW_MODULE's own code at -O0
define cov_build
	rm -rf $(1)
	$(COV_VERILATE) --top-module $(2) -f $(3) $(5) --Mdir $(1) -o $(2)
	$(MAKE) --no-print-directory -C $(1) -j$(COV_JOBS) -f $(CURDIR)/dv/coverage/build.mk \
	  VM_PREFIX=V$(2) COV_SLOW_MODULE=$(4) $(6) > $(1).log 2>&1 || { tail -n 30 $(1).log; exit 1; }
endef

$(COV_TOP): $(COV_DPI) $(COV_SOURCES) $(COV_TOP_SOURCES)
	$(call cov_build,$(COV_DIR)/top,mms_tb,dv/tb/top.f,mms_tb)

$(COV_CRC): $(COV_DPI) $(COV_SOURCES) $(wildcard dv/unit/crc/*)
	$(call cov_build,$(COV_DIR)/crc,tb_mms_crc,dv/unit/crc/crc.f,)

$(COV_ASM): $(COV_DPI) $(COV_SOURCES) $(wildcard dv/unit/asm/*)
	$(call cov_build,$(COV_DIR)/asm,tb_mms_asm,dv/unit/asm/asm.f,)

# The transmit cover points bind themselves into mms_txtb, whose line monitor,
# clients and models they read, so the loopback bench has none
$(COV_TXTB): $(COV_DPI) $(COV_SOURCES) $(COV_TX_SOURCES)
	$(call cov_build,$(COV_DIR)/txtb,mms_txtb,dv/tx/top.f,mms_txtb,$(COV_TX_COVER))

# Both blocks' file lists name the library units, so the loopback reads them twice
$(COV_TXLB): $(COV_DPI) $(COV_SOURCES) $(COV_TX_SOURCES) $(COV_TXLB_SOURCES)
	$(call cov_build,$(COV_DIR)/txlb,mms_txlb,dv/tx/loopback/mms_txlb.f,mms_txlb,-Wno-MODDUP)

# The replication and elimination bench keeps its loops rolled, because Verilator
# inlines all its tests into one C++ function, and that function is built at -O0
# like the receive bench's. Its cover points bind themselves into mms_frtb.
COV_FR_VERILATE := --unroll-count 4 --unroll-stmts 16 $(COV_FR_COVER)
COV_FR_RULES := dv/frer/rules.mk dv/frer/directed.mk dv/frer/registers.mk dv/frer/edges.mk \
  dv/frer/counters.mk dv/frer/review.mk dv/frer/coverage.mk
# gen-wrap, 65,556 host frames, is left out. It is by far the longest run (about
# 350 CPU seconds) and reached no point or bin that the other runs miss when the
# data were merged without it. The runs of a minute or more start first.
COV_FR_SKIP := test-frer-gen-wrap
COV_FR_FIRST := $(addprefix test-frer-,random-1 random-2 random-3 random-4 random-discard-1 \
  random-discard-2 random-stall-1 random-stall-2 random-stall-3 random-stall-4 latency gen-short \
  review-gen-install-limit recovery-reset recovery-reset-odd long-frames gen-full pop-reads)

# Only the file that holds the test coroutine is built at -O0
$(COV_FRTB): $(COV_DPI) $(COV_SOURCES) $(COV_FR_SOURCES)
	$(call cov_build,$(COV_DIR)/frtb,mms_frtb,dv/frer/top.f,mms_frtb,$(COV_FR_VERILATE),COV_SLOW_SIZE=4M)

# Each block's RTL points go by the hierarchy of their instance, because the
# blocks share the library units and the CRC include, or by their file where
# Verilator has merged instance names across blocks. Covergroups go by their file.
COV_BLOCK_RX := rx:mms_tb.u_dut.*,tb_mms_crc.*,tb_mms_asm.*,mms_txlb.*.u_rx.*:rtl/mms_rx.f,dv/checkers/checkers.f:dv/tb/*
COV_BLOCK_TX := tx:mms_txtb.u_dut.*,mms_txlb.*.u_tx.*:rtl/mms_tx.f,dv/checkers/tx_checkers.f:dv/tx/*
COV_BLOCK_FR := frer:mms_frtb.u_dut.*:rtl/mms_frer.f,dv/checkers/frer_checkers.f:dv/frer/*

.PHONY: coverage coverage-build
coverage-build: $(COV_TOP) $(COV_CRC) $(COV_ASM) $(COV_TXTB) $(COV_TXLB) $(COV_FRTB)

# Every top-level run of the three blocks and the transmit loopback, as their
# make targets run them, and the unit tests with the seeds their own targets use.
# A failed run, a block's total below the threshold, or a cover-point bin that is
# not hit and not left out with a reason fails.
coverage: coverage-build
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs
	@status=0; \
	python3 $(COV_SCRIPT) run --out $(COV_DIR) --suite tb_test:dv/tb/rules.mk:$(COV_TOP) \
	  --suite txtb_test:dv/tx/rules.mk:$(COV_TXTB) --suite txgate_test:dv/tx/gate.mk:$(COV_TXTB) \
	  --suite txlink_test:dv/tx/link.mk:$(COV_TXTB) \
	  --suite txlb_test:dv/tx/loopback/rules.mk:$(COV_TXLB) \
	  $(foreach rules,$(COV_FR_RULES),--suite frtb_test:$(rules):$(COV_FRTB):test-frer-) \
	  --skip "$(COV_FR_SKIP)" --first "$(COV_FR_FIRST)" \
	  --jobs $(COV_JOBS) --timeout $(TEST_TIMEOUT) --known-fail "$(KNOWN_FAIL)" \
	  --unit crc:test-crc:$(COV_CRC):+verilator+seed+$(CRC_SEED) \
	  $(foreach seed,$(ASM_SEEDS),--unit asm-$(seed):test-asm:$(COV_ASM):+seed=$(seed):+verilator+seed+$(seed)) \
	  || status=1; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat || status=1; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > /dev/null || status=1; \
	python3 $(COV_SCRIPT) report --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --threshold $(COV_THRESHOLD) --block "$(COV_BLOCK_RX)" --block "$(COV_BLOCK_TX)" --block "$(COV_BLOCK_FR)" \
	  | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	exit $$status
