# Formal proofs of the reassembly, transmit merge, gate list, recovery engine and replication buffer invariants

# The job files name the scaled copies in this folder, so it can't be moved
override FORMAL_BUILD := build/formal
FORMAL_TASKS := hold close order once good drain pending expiry wrap expiry_reach
FORMAL_TX_TASKS := merge_words txq_order merge_fragment merge_order merge_once merge_delay
FORMAL_GCL_TASKS := gcl_events gcl_jump gcl_step gcl_reach gcl_jump_reach
FORMAL_RCVY_TASKS := rcvy_timing rcvy_interlock rcvy_once_bmc
FORMAL_ISSUE_TASKS := rcvy_sw_bound rcvy_exp_bound
FORMAL_ONCE_TASKS := rcvy_once
FORMAL_BUF_TASKS := rxbuf_owner rxbuf_order rxbuf_owner_b rxbuf_order_b txbuf_owner txbuf_order \
  txbuf_discard txbuf_egress rxbuf_reach txbuf_reach txbuf_discard_reach
FORMAL_RUNS := $(addprefix mms_asm:,$(FORMAL_TASKS)) $(addprefix mms_merge:,$(FORMAL_TX_TASKS)) \
  $(addprefix mms_gcl:,$(FORMAL_GCL_TASKS)) $(addprefix mms_frer_rcvy:,$(FORMAL_RCVY_TASKS)) \
  $(addprefix mms_frer_rcvy_issue:,$(FORMAL_ISSUE_TASKS)) \
  $(addprefix mms_frer_rcvy_once:,$(FORMAL_ONCE_TASKS)) $(addprefix mms_frer_buf:,$(FORMAL_BUF_TASKS))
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

# The transmit proofs run on copies scaled down in the same way. Input
# buffers hold 4 beats, the commit margin is 120 ns, and in mms_merge every
# 60-octet figure of the break rule and padding becomes 12 octets (3 words)
# and the 64 octets per addFragSize become 16 (4 words). Each edit must match
# exactly once, so a changed source line stops the build instead of leaving a
# figure unscaled.
FORMAL_TX_DIR := $(FORMAL_BUILD)/tx
FORMAL_TX_DEFS := $(FORMAL_TX_DIR)/mms_tx_defs.vh
FORMAL_TX_MERGE := $(FORMAL_TX_DIR)/mms_merge.v

# $(call formal_edit,FROM,TO,FILE): replace one line fragment, which must occur once
comma := ,
formal_edit = n=$$(grep -cF "$(1)" $(3)); \
  if [ "$$n" != 1 ]; then echo "formal: $(1) found $$n times in $(3)"; rm -f $(3); exit 1; fi; \
  sed -i "s/$(1)/$(2)/" $(3)

$(FORMAL_TX_DEFS): rtl/include/mms_tx_defs.vh
	@mkdir -p $(dir $@)
	@cp $< $@
	@$(call formal_edit,localparam integer TXQ_DEPTH = 32;,localparam integer TXQ_DEPTH = 4;,$@)
	@$(call formal_edit,localparam integer TXQ_ADDR_W = 5;,localparam integer TXQ_ADDR_W = 2;,$@)
	@$(call formal_edit,GCL_COMMIT_MARGIN = 32'd2_000;,GCL_COMMIT_MARGIN = 32'd120;,$@)

$(FORMAL_TX_MERGE): rtl/mms_merge.v
	@mkdir -p $(dir $@)
	@cp $< $@
	@$(call formal_edit,MIN_BASE_WORDS = 6'd15;,MIN_BASE_WORDS = 6'd3;,$@)
	@$(call formal_edit,TAIL_REST = 14'd64;,TAIL_REST = 14'd16;,$@)
	@$(call formal_edit,PAD_LEN = 14'd60;,PAD_LEN = 14'd12;,$@)
	@$(call formal_edit,TAIL_REST_NEXT = 14'd68;,TAIL_REST_NEXT = 14'd20;,$@)
	@$(call formal_edit,PAD_LAST_WORD = 4'd14;,PAD_LAST_WORD = 4'd2;,$@)
	@$(call formal_edit,MIN_BASE_WORDS + {cfg_add_frag$(comma) 4'd0},MIN_BASE_WORDS + {2'b00$(comma) cfg_add_frag$(comma) 2'd0},$@)

# The buffer proofs of the replication and elimination block run on copies
# with 8-beat buffers, 4 descriptors and frames of at most 28 octets, which
# the script writes and checks edit by edit
FORMAL_FRER_DIR := $(FORMAL_BUILD)/frer
FORMAL_FRER_STAMP := $(FORMAL_FRER_DIR)/.scaled

$(FORMAL_FRER_STAMP): dv/formal/mms_frer_scale.py rtl/include/mms_frer_defs.vh rtl/mms_frer_in.v \
  rtl/mms_frer_elim.v rtl/mms_frer_gen.v rtl/mms_frer_rep.v
	@rm -rf $(FORMAL_FRER_DIR)
	python3 dv/formal/mms_frer_scale.py $(FORMAL_FRER_DIR)
	@touch $@

.PHONY: formal

# Only a job that sby reports as PASS counts; a time-out or an undecided proof fails
# Each job gets a folder of its own, because parallel jobs that share one
# prefix also share sby's status database and can break each other's runs
formal: $(FORMAL_DEFS) $(FORMAL_TX_DEFS) $(FORMAL_TX_MERGE) $(FORMAL_FRER_STAMP)
	@rm -f $(FORMAL_BUILD)/*.result
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  sby=$${1%%:*}; task=$${1#*:}; start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_BUILD)/$$task/$$sby dv/formal/$$sby.sby $$task > $(FORMAL_BUILD)/$$task.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  word=$$(cat $(FORMAL_BUILD)/$$task/$${sby}_$$task/status 2>/dev/null | awk "{print \$$1}"); \
	  if [ $$status -eq 0 ] && [ "$$word" = PASS ]; then result=PASS; else result="FAIL rc=$$status status=$${word:-none}"; fi; \
	  echo "$$result $${seconds}s" > $(FORMAL_BUILD)/$$task.result; \
	  echo "formal $$task: $$result, $${seconds} s"' sh {}
	@passed=0; failed=0; \
	for task in $(FORMAL_TASKS) $(FORMAL_TX_TASKS) $(FORMAL_GCL_TASKS) $(FORMAL_RCVY_TASKS) \
	  $(FORMAL_ISSUE_TASKS) $(FORMAL_ONCE_TASKS) $(FORMAL_BUF_TASKS); do \
	  if [ -f $(FORMAL_BUILD)/$$task.result ] && [ "$$(awk '{print $$1; exit}' $(FORMAL_BUILD)/$$task.result)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    grep -E 'Assert failed|summary: .*failed|DONE' $(FORMAL_BUILD)/$$task.log 2>/dev/null | tail -n 3; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
