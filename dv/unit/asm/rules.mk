# Unit test of the reassembly, one run per seed

ASM_FILES := dv/unit/asm/asm.f
ASM_SEEDS ?= 1 2 3

TESTS += test-asm
.PHONY: test-asm
test-asm:
	$(foreach seed,$(ASM_SEEDS),$(call sim_run,$(ASM_FILES),tb_mms_asm,$(seed),,+seed=$(seed)) &&) true

