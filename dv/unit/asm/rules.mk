# Unit test of the reassembly, one run per seed, and the cases that fail on the current RTL

ASM_FILES := dv/unit/asm/asm.f
ASM_SEEDS ?= 1 2 3

TESTS += test-asm test-asm-known
.PHONY: test-asm test-asm-known
test-asm:
	$(foreach seed,$(ASM_SEEDS),$(call sim_run,$(ASM_FILES),tb_mms_asm,$(seed),,+seed=$(seed)) &&) true

test-asm-known:
	$(call sim_run,$(ASM_FILES),tb_mms_asm,1,,+seed=1 +known)
