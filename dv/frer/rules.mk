# Top-level testbench of mms_frer

FRTB_BUILD := build/frtb
FRTB_FILELIST := dv/frer/top.f
FRTB_SOURCES := $(wildcard dv/frer/*.sv dv/frer/*.svh dv/frer/model/*.sv dv/common/*.sv)

CLEAN_DIRS += $(FRTB_BUILD)

# $(call frtb_test,NAME,TEST,SEED,PLUSARGS): one test target, from a random state of mms_frer
define frtb_test
TESTS += test-frer-$(1)
.PHONY: test-frer-$(1)
test-frer-$(1):
	@mkdir -p $(RESULTS) $(FRTB_BUILD)
	$$(call sim_run,$$(FRTB_FILELIST),mms_frtb,$(3),,+test=$(2) +name=frer-$(1) +seed=$(3) $(4) $$(call sim_random_state,$(3),mms_frer)) | tee $(FRTB_BUILD)/$(1).log; \
	status=$$$${PIPESTATUS[0]}; grep '^figure:' $(FRTB_BUILD)/$(1).log > $(RESULTS)/frer-$(1).figures || true; exit $$$$status
endef

$(eval $(call frtb_test,smoke,smoke,301,))
$(eval $(call frtb_test,random-1,random,311,))
$(eval $(call frtb_test,random-2,random,312,))
$(eval $(call frtb_test,random-3,random,313,))
$(eval $(call frtb_test,random-4,random,314,+phases=3 +frames=400))
$(eval $(call frtb_test,reset,reset,321,))
$(eval $(call frtb_test,rcv-throughput,rcv_throughput,331,))
$(eval $(call frtb_test,gen-throughput,gen_throughput,332,))
$(eval $(call frtb_test,latency,latency,333,))
$(eval $(call frtb_test,recovery-reset,recovery_reset,334,+tick=64))
$(eval $(call frtb_test,recovery-reset-odd,recovery_reset,335,+tick=67))
$(eval $(call frtb_test,long-frames,long_frames,336,))
$(eval $(call frtb_test,timestamp,timestamp,337,))
$(eval $(call frtb_test,random-stall-1,random,561,+phases=3 +frames=300 +gap_max=100 +rcv_ready_min=95 +rcv_stall_max=2500))
$(eval $(call frtb_test,random-stall-2,random,562,+phases=3 +frames=300 +gap_max=100 +rcv_ready_min=95 +rcv_stall_max=2500))
$(eval $(call frtb_test,random-stall-3,random,563,+phases=3 +frames=300 +gap_max=100 +rcv_ready_min=95 +rcv_stall_max=2500))
$(eval $(call frtb_test,random-stall-4,random,566,+phases=3 +frames=300 +gap_max=100 +rcv_ready_min=95 +rcv_stall_max=2500))
$(eval $(call frtb_test,descriptors-a,descriptors,341,+port=0))
$(eval $(call frtb_test,descriptors-b-drops,descriptors,342,+port=1 +drop=2))
$(eval $(call frtb_test,descriptor-return,descriptor_return,344,+port=1))
$(eval $(call frtb_test,descriptor-return-10,descriptor_return,344,+port=1 +taken=10))
$(eval $(call frtb_test,descriptor-return-9,descriptor_return,345,+port=0 +taken=9))
$(eval $(call frtb_test,discard-commit,discard_commit,351,+after=2))
$(eval $(call frtb_test,discard-commit-0,discard_commit,351,+after=0))
$(eval $(call frtb_test,random-discard-1,random,701,+phases=4 +frames=300 +discard))
$(eval $(call frtb_test,random-discard-2,random,703,+phases=4 +frames=300 +discard))


# The same testbench in Verilator, for line and branch coverage. Verilator
# inlines every waiting task into the process that runs the tests, so that
# process becomes one very large C++ function. We keep loops rolled and
# build it at -O0 without the precompiled header, because g++ otherwise spent
# more than 15 minutes on it.
FRTB_VERILATOR_FLAGS ?=
FRTB_VERILATOR_DIR := $(FRTB_BUILD)/verilator

.PHONY: frtb-verilator
frtb-verilator: $(FRTB_SOURCES)
	verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --unroll-count 4 --unroll-stmts 16 \
	  --top-module mms_frtb -f $(FRTB_FILELIST) $(FRTB_VERILATOR_FLAGS) \
	  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O0 OPT_GLOBAL=-O0 VK_PCH_I_SLOW= VK_PCH_I_FAST=" \
	  --Mdir $(FRTB_VERILATOR_DIR) -o mms_frtb
