# Formal proofs of the reassembly invariants

FORMAL_SBY := dv/formal/mms_asm.sby
FORMAL_BUILD := build/formal
FORMAL_TASKS := hold close order once good drain pending wrap
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 420
CLEAN_DIRS += $(FORMAL_BUILD)

# The proofs run with the shortest legal frame cut to 12 octets, so that a
# good frame fits in a short trace
FORMAL_MIN_FRAME := 12
FORMAL_DEFS := $(FORMAL_BUILD)/include/mms_c99_defs.vh

$(FORMAL_DEFS): rtl/include/mms_c99_defs.vh
	@mkdir -p $(dir $@)
	sed 's/^localparam integer C99_MIN_FRAME_LEN = [0-9]*;/localparam integer C99_MIN_FRAME_LEN = $(FORMAL_MIN_FRAME);/' $< > $@
	@grep -q 'C99_MIN_FRAME_LEN = $(FORMAL_MIN_FRAME);' $@ || { echo "formal: minimum frame length not found in $<"; rm -f $@; exit 1; }

.PHONY: formal

# Only a job that sby reports as PASS counts; a time-out or an undecided proof fails
# Each job gets a folder of its own, because parallel jobs that share one
# prefix also share sby's status database and can break each other's runs
formal: $(FORMAL_DEFS)
	@rm -f $(FORMAL_BUILD)/*.result
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_BUILD)/{}/mms_asm $(FORMAL_SBY) {} > $(FORMAL_BUILD)/{}.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  word=$$(cat $(FORMAL_BUILD)/{}/mms_asm_{}/status 2>/dev/null | awk "{print \$$1}"); \
	  if [ $$status -eq 0 ] && [ "$$word" = PASS ]; then result=PASS; else result="FAIL rc=$$status status=$${word:-none}"; fi; \
	  echo "$$result $${seconds}s" > $(FORMAL_BUILD)/{}.result; \
	  echo "formal {}: $$result, $${seconds} s"'
	@passed=0; failed=0; \
	for task in $(FORMAL_TASKS); do \
	  if [ -f $(FORMAL_BUILD)/$$task.result ] && [ "$$(awk '{print $$1; exit}' $(FORMAL_BUILD)/$$task.result)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    grep -E 'Assert failed|summary: .*failed|DONE' $(FORMAL_BUILD)/$$task.log 2>/dev/null | tail -n 3; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
