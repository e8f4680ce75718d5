# Two-port loopback of mms_tx and mms_rx

TXLB_FILELIST := dv/tx/loopback/mms_txlb.f

# $(call txlb_test,NAME,SEED,PLUSARGS): one loopback target, the transmitters started from a random register state
define txlb_test
TESTS += test-tx-loopback-$(1)
.PHONY: test-tx-loopback-$(1)
test-tx-loopback-$(1): $$(TB_DPI)
	$$(call sim_run,$$(TXLB_FILELIST),mms_txlb,$(2),$$(TB_DPI),+seed=$(2) +name=tx-loopback-$(1) $(3) $$(call sim_random_state,$(2),mms_tx))
endef

$(eval $(call txlb_test,10g,701,+period=1 +frames=150))
$(eval $(call txlb_test,2g5,702,+period=4 +frames=60))
$(eval $(call txlb_test,1g,703,+period=10))

