# Top-level testbench of mms_tx

TXTB_BUILD := build/txtb
TXTB_FILELIST := dv/tx/top.f
TXTB_DPI := $(TXTB_BUILD)/libmms_txdpi.so
TXTB_SOURCES := $(wildcard dv/tx/*.sv dv/tx/*.svh dv/tx/model/*.sv dv/tx/model/*.svh dv/common/*.sv)
TXTB_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

TEST_PREREQS += $(TXTB_DPI)
CLEAN_DIRS += $(TXTB_BUILD)

$(TXTB_DPI): dv/tb/dpi/mms_crc_dpi.c
	@mkdir -p $(TXTB_BUILD)
	gcc -O2 -fPIC -shared -I$(TXTB_VLTSTD) -o $@ $< -lz

# $(call txtb_test,NAME,TEST,SEED,PLUSARGS): one test target, from a random state of mms_tx
define txtb_test
TESTS += test-tx-$(1)
.PHONY: test-tx-$(1)
test-tx-$(1): $$(TXTB_DPI)
	$$(call sim_run,$$(TXTB_FILELIST),mms_txtb,$(3),$$(TXTB_DPI),+test=$(2) +name=tx-$(1) +seed=$(3) $(4) $$(call sim_random_state,$(3),mms_tx))
endef

$(eval $(call txtb_test,smoke,smoke,101,))
$(eval $(call txtb_test,random-10g,random,111,+period=1))
$(eval $(call txtb_test,random-5g,random,112,+period=2))
$(eval $(call txtb_test,random-2g5,random,113,+period=4 +frames=200))
$(eval $(call txtb_test,random-1g,random,114,+period=10 +frames=100))
$(eval $(call txtb_test,random-reset,random,115,+period=1 +frames=300 +resets=4))
$(eval $(call txtb_test,random-hold-10g,random,116,+period=1 +hold))
$(eval $(call txtb_test,random-hold-2g5,random,117,+period=4 +frames=200 +hold))
$(eval $(call txtb_test,line-rate-10g,line_rate,121,+period=1))
$(eval $(call txtb_test,line-rate-5g,line_rate,122,+period=2))
$(eval $(call txtb_test,line-rate-2g5,line_rate,123,+period=4))
$(eval $(call txtb_test,line-rate-1g,line_rate,124,+period=10))
$(eval $(call txtb_test,latency-10g,latency,131,+period=1))
$(eval $(call txtb_test,latency-5g,latency,132,+period=2))
$(eval $(call txtb_test,latency-2g5,latency,133,+period=4))
$(eval $(call txtb_test,latency-1g,latency,134,+period=10))
$(eval $(call txtb_test,express-delay-a0,express_delay,141,+add_frag=0))
$(eval $(call txtb_test,express-delay-a1,express_delay,142,+add_frag=1))
$(eval $(call txtb_test,express-delay-a2,express_delay,143,+add_frag=2))
$(eval $(call txtb_test,express-delay-a3,express_delay,144,+add_frag=3))
$(eval $(call txtb_test,express-delay-gaps,express_delay,145,+add_frag=0 +gaps))
$(eval $(call txtb_test,break-rule-a0,break_rule,151,+add_frag=0))
$(eval $(call txtb_test,break-rule-a1,break_rule,152,+add_frag=1))
$(eval $(call txtb_test,hold-a0,hold,161,+add_frag=0))
$(eval $(call txtb_test,hold-a2,hold,162,+add_frag=2))
$(eval $(call txtb_test,hold-inside,hold_inside,163,))
$(eval $(call txtb_test,verify-hold,verify_hold,164,))
$(eval $(call txtb_test,underrun,underrun,171,))
$(eval $(call txtb_test,length-error,length_error,172,))
$(eval $(call txtb_test,abort,abort,173,))
$(eval $(call txtb_test,pre-en,pre_en,174,))
$(eval $(call txtb_test,verify-fail,verify_fail,175,))
$(eval $(call txtb_test,link,link,176,))
$(eval $(call txtb_test,abandon-flush,abandon_flush,192,+watchdog=400000))
$(eval $(call txtb_test,abandon-header,abandon_header,193,+watchdog=400000))
$(eval $(call txtb_test,abandon-continuation-header,abandon_continuation_header,251,+watchdog=400000))
$(eval $(call txtb_test,abandon-continuation-header-2g5,abandon_continuation_header,252,+period=4 +watchdog=800000))
$(eval $(call txtb_test,abort-padded,abort_padded,253,))
$(eval $(call txtb_test,hold-sweep,hold_sweep,254,+period=4))
$(eval $(call txtb_test,verify-disabled-link,verify_disabled_link,255,))
$(eval $(call txtb_test,tx-en,tx_en,177,))
$(eval $(call txtb_test,fragments,fragments,178,))
$(eval $(call txtb_test,verify-zero,verify_zero,179,))
$(eval $(call txtb_test,respond-kept,respond_kept,190,))
$(eval $(call txtb_test,verify-expiry-edge,verify_expiry_edge,191,))
$(eval $(call txtb_test,mt1,break_rule,181,+add_frag=0))
$(eval $(call txtb_test,mt2,mt2,182,))
$(eval $(call txtb_test,mt3,mt3,183,))
$(eval $(call txtb_test,mt4,mt4,184,))
$(eval $(call txtb_test,mt5,mt5,185,))
$(eval $(call txtb_test,mt6,mt6,186,))
$(eval $(call txtb_test,mt7,mt7,187,))
$(eval $(call txtb_test,release-sweep,release_sweep,194,+period=4))
$(eval $(call txtb_test,release-in-verify,release_in_verify,195,+period=2))
$(eval $(call txtb_test,respond-before-verify,respond_before_verify,196,))
$(eval $(call txtb_test,verify-succeeded-link,verify_succeeded_link,197,))
$(eval $(call txtb_test,verify-failed-link,verify_failed_link,198,))
$(eval $(call txtb_test,verify-failed-off,verify_failed_off,199,))

# The same testbench in Verilator, for line and branch coverage
TXTB_VERILATOR_FLAGS ?=
TXTB_VERILATOR_DIR := $(TXTB_BUILD)/verilator

.PHONY: txtb-verilator
txtb-verilator: $(TXTB_DPI) $(TXTB_SOURCES)
	verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module mms_txtb -f $(TXTB_FILELIST) $(TXTB_VERILATOR_FLAGS) \
	  -LDFLAGS "$(CURDIR)/$(TXTB_DPI) -Wl,-rpath,$(CURDIR)/$(TXTB_BUILD) -lz" \
	  --Mdir $(TXTB_VERILATOR_DIR) -o mms_txtb

# Link-loss tests at every rate
include dv/tx/link.mk
