# Top-level testbench of mms_tx

TXTB_BUILD := build/txtb
TXTB_FILELIST := dv/tx/top.f
TXTB_DPI := $(TXTB_BUILD)/libmms_txdpi.so
TXTB_SOURCES := $(wildcard dv/tx/*.sv dv/tx/*.svh dv/tx/model/*.sv dv/tx/model/*.svh)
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
$(eval $(call txtb_test,random-2g5,random,113,+period=4 +frames=150))
$(eval $(call txtb_test,random-1g,random,114,+period=10 +frames=80))

# The same testbench in Verilator, for line and branch coverage
TXTB_VERILATOR_FLAGS ?=
TXTB_VERILATOR_DIR := $(TXTB_BUILD)/verilator

.PHONY: txtb-verilator
txtb-verilator: $(TXTB_DPI) $(TXTB_SOURCES)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module mms_txtb -f $(TXTB_FILELIST) $(TXTB_VERILATOR_FLAGS) \
	  -LDFLAGS "$(CURDIR)/$(TXTB_DPI) -Wl,-rpath,$(CURDIR)/$(TXTB_BUILD) -lz" \
	  --Mdir $(TXTB_VERILATOR_DIR) -o mms_txtb
