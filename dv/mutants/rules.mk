# Mutation testing on copies of rtl/, and the tests added for mutants that survived

MUTANT_DIR := dv/mutants
MUTANT_BUILD := build/mutants
MUTANT_DPI := $(MUTANT_BUILD)/tests/libmms_dpi.so
MUTANT_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
MUTANT_JOBS ?= 4

# Units whose rows run in `make mutants`
MUTANT_UNITS ?= mms_rxin mms_smd mms_crc mms_asm mms_exp mms_obuf mms_regs

TEST_PREREQS += $(MUTANT_DPI)
CLEAN_DIRS += $(MUTANT_BUILD)

$(MUTANT_DPI): dv/tb/dpi/mms_crc_dpi.c
	@mkdir -p $(dir $@)
	gcc -O2 -fPIC -shared -I$(MUTANT_VLTSTD) -o $@ $< -lz

TESTS += test-mutants-edges

.PHONY: test-mutants-edges mutants

test-mutants-edges: $(MUTANT_DPI)
	$(call sim_run,$(MUTANT_DIR)/tests/edges.f,tb_mms_rx_edges,1,$(MUTANT_DPI),+seed=1)

mutants:
	python3 $(MUTANT_DIR)/run.py --jobs $(MUTANT_JOBS) --units "$(MUTANT_UNITS)"
