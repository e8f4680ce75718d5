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


# Under a gate schedule on both transmitters, link losses on A to B and random tready at the receive clients
$(eval $(call txlb_test,gate-10g,711,+period=1 +frames=150 +gate))
$(eval $(call txlb_test,gate-2g5,712,+period=4 +frames=60 +gate +add_frag=2))
$(eval $(call txlb_test,link-10g,721,+period=1 +frames=150 +link_losses=3))
$(eval $(call txlb_test,link-1g,722,+period=10 +frames=40 +link_losses=2))
$(eval $(call txlb_test,ready-10g,731,+period=1 +frames=150 +ready))
$(eval $(call txlb_test,ready-5g,732,+period=2 +frames=80 +ready))
$(eval $(call txlb_test,all-10g,741,+period=1 +frames=150 +gate +link_losses=3 +ready))
$(eval $(call txlb_test,all-2g5,742,+period=4 +frames=80 +gate +link_losses=2 +ready))

# Link losses on both ports, alone and overlapping, with either port rising first
$(eval $(call txlb_test,link-both-10g,751,+period=1 +frames=150 +link_losses=7 +link_both))
$(eval $(call txlb_test,link-both-5g,752,+period=2 +frames=100 +link_losses=6 +link_both))
$(eval $(call txlb_test,link-both-2g5,753,+period=4 +frames=70 +link_losses=6 +link_both))
$(eval $(call txlb_test,link-both-1g,754,+period=10 +frames=40 +link_losses=4 +link_both))
