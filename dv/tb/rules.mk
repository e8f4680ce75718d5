# Top-level testbench of mms_rx

TB_BUILD := build/tb
TB_FILELIST := dv/tb/top.f
TB_DPI := $(TB_BUILD)/libmms_dpi.so
TB_DPI_SOURCES := dv/tb/dpi/mms_crc_dpi.c dv/tb/dpi/mms_tb_dpi.c
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/model/*.sv dv/common/*.sv)
TB_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

TEST_PREREQS += $(TB_DPI)
CLEAN_DIRS += $(TB_BUILD)

$(TB_DPI): $(TB_DPI_SOURCES) sw/include/mms_rx_regs.h
	@mkdir -p $(TB_BUILD)
	gcc -O2 -fPIC -shared -I$(TB_VLTSTD) -Isw/include -o $@ $(TB_DPI_SOURCES) -lz

# $(call tb_test,NAME,TEST,SEED,PLUSARGS): one test target, started from a random register state
define tb_test
TESTS += test-top-$(1)
.PHONY: test-top-$(1)
test-top-$(1): $$(TB_DPI)
	$$(call sim_run,$$(TB_FILELIST),mms_tb,$(3),$$(TB_DPI),+test=$(2) +name=top-$(1) +seed=$(3) $(4) $$(call sim_random_state,$(3),mms_rx))
endef

$(eval $(call tb_test,smoke,smoke,1,))
$(eval $(call tb_test,latency-10g,latency,11,+period=1))
$(eval $(call tb_test,latency-5g,latency,12,+period=2))
$(eval $(call tb_test,latency-2g5,latency,13,+period=4))
$(eval $(call tb_test,latency-1g,latency,14,+period=10))
$(eval $(call tb_test,throughput-10g,throughput,21,+period=1))
$(eval $(call tb_test,throughput-5g,throughput,22,+period=2))
$(eval $(call tb_test,throughput-2g5,throughput,23,+period=4))
$(eval $(call tb_test,throughput-1g,throughput,24,+period=10))
$(eval $(call tb_test,line-errors,line_errors,31,))
$(eval $(call tb_test,frame-errors,frame_errors,32,))
$(eval $(call tb_test,buffer-full,buffer_full,33,))
$(eval $(call tb_test,preemption,preemption,34,))
$(eval $(call tb_test,line-error-frames,line_error_frames,30,))
$(eval $(call tb_test,waits,waits,35,))
$(eval $(call tb_test,verify,verify,36,))
$(eval $(call tb_test,registers,registers,37,))
$(eval $(call tb_test,reset,reset,38,))
$(eval $(call tb_test,enables,enables,39,))
$(eval $(call tb_test,counter-events,counter_events,40,))
$(eval $(call tb_test,long-mpackets,long_mpackets,45,))
$(eval $(call tb_test,oversize-fragment-end-10g,oversize_fragment_end,71,+period=1))
$(eval $(call tb_test,oversize-fragment-end-2g5,oversize_fragment_end,72,+period=4))
$(eval $(call tb_test,expiry-line-errors-10g,expiry_line_errors,73,+period=1))
$(eval $(call tb_test,expiry-line-errors-5g,expiry_line_errors,74,+period=2))
$(eval $(call tb_test,random-10g,random,41,+period=1))
$(eval $(call tb_test,random-2g5,random,42,+period=4))
$(eval $(call tb_test,random-1g,random,43,+period=10))
$(eval $(call tb_test,random-stress-10g,random,61,+period=1 +stress=2))
$(eval $(call tb_test,random-stress-2g5,random,62,+period=4 +stress=2))
$(eval $(call tb_test,random-stress-1g,random,63,+period=10 +stress=2))
$(eval $(call tb_test,random-stress-window,random,306,+period=1 +stress=1))
$(eval $(call tb_test,random-stress-expiry,random,404,+period=1 +stress=2))
$(eval $(call tb_test,campaign,campaign,51,+fragments=20000 +watchdog=4000000))
$(eval $(call tb_test,campaign-lost-start,campaign,52,+fragments=5000 +start_damage=50))

# The same testbench in Verilator, which measures line and branch coverage. The
# DPI library is linked as built by gcc, so that its C functions keep C linkage.
TB_VERILATOR_FLAGS ?=
TB_VERILATOR_DIR := $(TB_BUILD)/verilator

.PHONY: tb-verilator
tb-verilator: $(TB_DPI) $(TB_SOURCES)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module mms_tb -f $(TB_FILELIST) $(TB_VERILATOR_FLAGS) \
	  -LDFLAGS "$(CURDIR)/$(TB_DPI) -Wl,-rpath,$(CURDIR)/$(TB_BUILD) -lz" \
	  --Mdir $(TB_VERILATOR_DIR) -o mms_tb
