# Protocol models, run outside CI

RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_SRC := dv/murphi/mms_frag_protocol.m
MODEL_SRC_MERGE := dv/murphi/mms_merge_protocol.m
MODEL_SRC_VERIFY := dv/murphi/mms_verify_protocol.m
MODEL_SRC_FRER_RCVY := dv/murphi/mms_frer_rcvy_protocol.m
MODEL_SRC_FRER_BUF := dv/murphi/mms_frer_buffer_protocol.m
MODEL_BUILD := build/model

# Runs named merge_* and verify_* take the transmit models, frer_rcvy_* and
# frer_buf_* the replication and elimination models
model_src = $(if $(filter merge_%,$(1)),$(MODEL_SRC_MERGE),$(if $(filter verify_%,$(1)),$(MODEL_SRC_VERIFY),$(if $(filter frer_rcvy_%,$(1)),$(MODEL_SRC_FRER_RCVY),$(if $(filter frer_buf_%,$(1)),$(MODEL_SRC_FRER_BUF),$(MODEL_SRC)))))

# Each run is NAME:CONSTANT=VALUE,... applied to a copy of the model
MODEL_RUNS := \
  spec:FRAMES=2 \
  spec_faults4:FRAMES=3,MAX_FAULTS=4 \
  spec_frames5:FRAMES=5,MAX_FAULTS=2 \
  merge_spec:PRE_FRAMES=2 \
  merge_frames5:PRE_FRAMES=5,EXP_FRAMES=1,MAX_ADD=0,VR_PACKETS=0 \
  merge_wrap:PRE_FRAMES=1,EXP_FRAMES=1,MIN_FRAG_WORDS=1,TAIL_WORDS=1,MAX_ADD=0,MAX_WORDS=7,EXPECT_WRAP=true \
  verify_spec:VERIFY_LIMIT=2 \
  verify_limit3:VERIFY_LIMIT=3,LOSSES=3,LINK_DROPS=2 \
  frer_rcvy_spec:STREAMS=1 \
  frer_rcvy_streams2:STREAMS=2,FRAMES=2,INSTALLS=0 \
  frer_rcvy_install2:INSTALLS=2,SW_EVENTS=0 \
  frer_rcvy_install4:INSTALLS=4,SW_EVENTS=0,EPOCH_LIMIT=true \
  frer_rcvy_seq8:SEQ_SPACE=8,HIST_LEN=3,SW_EVENTS=0 \
  frer_rcvy_other:OTHER_FRAMES=2,SW_EVENTS=0,INSTALLS=1 \
  frer_rcvy_take_no_seq:OTHER_FRAMES=2,SW_EVENTS=0,INSTALLS=1,TAKE_NO_SEQ=true \
  frer_buf_rx:GEN_SIDE=false \
  frer_buf_rx_desc1:GEN_SIDE=false,DESCS=1 \
  frer_buf_gen:RX_SIDE=false \
  frer_buf_gen_stalls2:RX_SIDE=false,STALLS=2

# Runs that must end on the named assertion. One thread keeps the search
# breadth-first, so the trace is a shortest one.
MODEL_CEX := \
  no_line_error:TRACE_CLOSES_PENDING=false:good \
  silent_loss:SILENT_LOSS=true:good \
  lane0_end:LANE0_END_IS_LINE_ERROR=true:clean \
  merge_no_tail:BREAK_CHECKS_TAIL=false:short_final \
  merge_tail_with_word:TAIL_AFTER_WORD=false:short_final \
  merge_new_first:CONTINUATION_FIRST=false:abort \
  merge_hold_continues:HOLD_BARS_CONTINUATION=false:hold \
  merge_without_p_active:BOUNDS_NEED_P_ACTIVE=false:offer \
  merge_add_lowered:BOUNDS_USE_FRAGMENT_ADD=false:offer \
  verify_clear_at_end:CLEAR_AT_START=false:owed \
  verify_stale_respond:STALE_RESPOND_IS_ERROR=true:stale \
  frer_rcvy_no_interlock:INTERLOCK=false,INSTALLS=0:rcvy_decision \
  frer_rcvy_no_epoch_check:EPOCH_CHECK=false:rcvy_matched \
  frer_rcvy_expiry_anytime:EXPIRY_NEEDS_ZERO=false,INSTALLS=0:rcvy_record \
  frer_rcvy_no_sticky:STICKY_SLOT=false,INSTALLS=0:rcvy_wait \
  frer_rcvy_reload_after_install:RELOAD_CHECKS_EPOCH=false:rcvy_timer \
  frer_rcvy_record_epoch:INSTALLS=4,SW_EVENTS=0,EPOCH_LIMIT=true,STALE_FLAG=false:rcvy_record \
  frer_rcvy_epoch_limit:INSTALLS=4,SW_EVENTS=0:rcvy_matched \
  frer_rcvy_wait_bound:NF_WAIT=4,INSTALLS=0:rcvy_wait \
  frer_rcvy_frame_bound:FRAME_WAIT=2,STREAMS=2,FRAMES=2,INSTALLS=0:rcvy_frame_wait \
  frer_buf_release_behind_head:GEN_SIDE=false,RX_FRAMES=3,RELEASE_AT_HEAD_ONLY=false:buf_overwrite \
  frer_buf_release_by_egress:GEN_SIDE=false,RELEASE_ANY_TIME=false:deadlock \
  frer_buf_pop_first:GEN_SIDE=false,POP_AFTER_READ=false:buf_released \
  frer_buf_gen_one_reader:RX_SIDE=false,GEN_WAITS_FOR_BOTH=false:gen_released \
  frer_buf_no_discard:RX_SIDE=false,DISCARD_MODE=false:deadlock

MODEL_CEX_good := good status
MODEL_CEX_clean := a frame without any fault closed in error
MODEL_CEX_short_final := a final fragment below the minimum
MODEL_CEX_abort := the receiver aborts a frame the transmitter did not abandon
MODEL_CEX_hold := a preemptable word past the hold bound
MODEL_CEX_offer := an express frame waits past the bound
MODEL_CEX_owed := a respond is requested while one is owed
MODEL_CEX_stale := verification succeeds on a respond to a verify sent before link_up fell
MODEL_CEX_rcvy_decision := a decision differs from the reference
MODEL_CEX_rcvy_matched := matched differs from the reference
MODEL_CEX_rcvy_record := a record differs from the reference
MODEL_CEX_rcvy_timer := a timer differs from the reference
MODEL_CEX_rcvy_wait := a non-frame event waits past the bound
MODEL_CEX_rcvy_frame_wait := a frame event waits past the bound
MODEL_CEX_buf_overwrite := a beat is written over a frame that still holds its space
MODEL_CEX_buf_released := the egress reads a beat whose space was released
MODEL_CEX_gen_released := a reader takes a descriptor that was released
MODEL_CEX_deadlock := deadlock

# $(call model_build,NAME,OVERRIDES,RUMUR_FLAGS): copy with constants replaced, generate, compile
define model_build
	@mkdir -p $(MODEL_BUILD)
	@cp $(call model_src,$(1)) $(MODEL_BUILD)/$(1).m; \
	  for setting in $(subst $(MODEL_COMMA), ,$(2)); do \
	    name=$${setting%%=*}; value=$${setting#*=}; \
	    sed -i "s/^  $$name : [^;]*;/  $$name : $$value;/" $(MODEL_BUILD)/$(1).m; \
	    grep -q "^  $$name : $$value;" $(MODEL_BUILD)/$(1).m || { echo "model $(1): no constant $$name"; exit 1; }; \
	  done
	$(RUMUR) --quiet --deadlock-detection stuck $(3) --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
endef

MODEL_COMMA := ,

.PHONY: model model-cex

model:
	$(foreach run,$(MODEL_RUNS),$(call model_run,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run)))))
	@echo "model: $(words $(MODEL_RUNS)) runs passed"

define model_run
	$(call model_build,$(1),$(2))
	@start=$$(date +%s); $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; status=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' $(MODEL_BUILD)/$(1).log); \
	  echo "model $(1) ($(2)): $$states, $$((end - start)) s"; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$(1).log; then \
	    sed -n '/error trace/,/End of the error trace/p' $(MODEL_BUILD)/$(1).log | grep -E 'failed|Rule|Startstate|violated|deadlock'; \
	    echo "model $(1): FAILED, see $(MODEL_BUILD)/$(1).log"; exit 1; fi

endef

model-cex:
	$(foreach run,$(MODEL_CEX),$(call model_cex_run,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(MODEL_CEX_$(word 3,$(subst :, ,$(run))))))
	@echo "model-cex: $(words $(MODEL_CEX)) counterexamples reproduced"

define model_cex_run
	$(call model_build,$(1),$(2),--threads 1)
	@$(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
	  echo "model $(1) ($(2)):"; \
	  sed -n '/error trace/,/End of the error trace/p' $(MODEL_BUILD)/$(1).log | grep -E 'failed|deadlock|Rule|Startstate'; \
	  if ! grep -Eq '((Assertion failed: .*|invariant ")$(3)|^[[:space:]]+$(3)$$)' $(MODEL_BUILD)/$(1).log; then \
	    echo "model $(1): expected counterexample not found"; exit 1; fi

endef
