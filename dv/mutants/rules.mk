# Mutation testing on copies of rtl/, and the tests added for mutants that survived

MUTANT_DIR := dv/mutants
MUTANT_BUILD := build/mutants
MUTANT_DPI := $(MUTANT_BUILD)/tests/libmms_dpi.so
MUTANT_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
MUTANT_JOBS ?= 4

# Units whose rows run in `make mutants`, from each block's table
MUTANT_UNITS ?= mms_rxin mms_smd mms_crc mms_asm mms_exp mms_obuf mms_regs
MUTANT_TX_UNITS ?= mms_txq mms_verify mms_gcl mms_merge mms_txcrc mms_txenc mms_txregs
MUTANT_FRER_UNITS ?= mms_frer_id mms_frer_rcvy mms_frer_in mms_frer_elim mms_frer_gen mms_frer_rep mms_frer_regs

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
	@status=0; \
	python3 $(MUTANT_DIR)/run.py --jobs $(MUTANT_JOBS) --units "$(MUTANT_UNITS)" || status=1; \
	$(if $(strip $(MUTANT_TX_UNITS)),python3 $(MUTANT_DIR)/run.py --jobs $(MUTANT_JOBS) --units "$(MUTANT_TX_UNITS)" \
	  --table $(MUTANT_DIR)/mutants_tx.tsv --top mms_tx || status=1;) \
	$(if $(strip $(MUTANT_FRER_UNITS)),python3 $(MUTANT_DIR)/run.py --jobs $(MUTANT_JOBS) --units "$(MUTANT_FRER_UNITS)" \
	  --table $(MUTANT_DIR)/mutants_frer.tsv --top mms_frer || status=1;) \
	exit $$status
