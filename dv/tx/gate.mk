# Gate schedule, register and reset tests of the transmit testbench

# $(call txgate_test,NAME,TEST,SEED,PLUSARGS): one test target, from a random state of mms_tx
define txgate_test
TESTS += test-tx-$(1)
.PHONY: test-tx-$(1)
test-tx-$(1): $$(TXTB_DPI)
	$$(call sim_run,$$(TXTB_FILELIST),mms_txtb,$(3),$$(TXTB_DPI),+test=$(2) +name=tx-$(1) +seed=$(3) $(4) $$(call sim_random_state,$(3),mms_tx))
endef

$(eval $(call txgate_test,gate-events,gate_events,201,))
$(eval $(call txgate_test,gate-events-lists,gate_events,202,))
$(eval $(call txgate_test,gate-commits,gate_commits,203,))
$(eval $(call txgate_test,gate-epoch,gate_epoch,204,))
$(eval $(call txgate_test,gate-copyback,gate_copyback,205,))
$(eval $(call txgate_test,gate-close-events,gate_close_events,206,))
$(eval $(call txgate_test,gate-limits,gate_limits,207,))
$(eval $(call txgate_test,gate-commit-meet,gate_commit_meet,208,))
$(eval $(call txgate_test,gate-disable,gate_disable,209,))
$(eval $(call txgate_test,gate-hold-traffic,gate_hold_traffic,215,))
$(eval $(call txgate_test,gate-jumps,gate_jumps,216,))
$(eval $(call txgate_test,registers,registers,211,))
$(eval $(call txgate_test,counter-clear,counter_clear,212,))
$(eval $(call txgate_test,reset-traffic,reset_traffic,213,))
$(eval $(call txgate_test,reset-states,reset_states,214,))
