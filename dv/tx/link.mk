# Link loss at each point of a frame and of its fragments, at every rate

# $(call txlink_test,NAME,TEST,SEED,PLUSARGS): one target, test-tx-link-NAME, from a random state of mms_tx
define txlink_test
TESTS += test-tx-link-$(1)
.PHONY: test-tx-link-$(1)
test-tx-link-$(1): $$(TXTB_DPI)
	$$(call sim_run,$$(TXTB_FILELIST),mms_txtb,$(3),$$(TXTB_DPI),+test=$(2) +name=tx-link-$(1) +seed=$(3) $(4) $$(call sim_random_state,$(3),mms_tx))
endef

$(eval $(call txlink_test,start-10g,link_start,401,+period=1))
$(eval $(call txlink_test,start-5g,link_start,402,+period=2))
$(eval $(call txlink_test,start-2g5,link_start,403,+period=4))
$(eval $(call txlink_test,start-1g,link_start,404,+period=10))

$(eval $(call txlink_test,header-10g,link_header,411,+period=1))
$(eval $(call txlink_test,header-5g,link_header,412,+period=2))
$(eval $(call txlink_test,header-2g5,link_header,413,+period=4))
$(eval $(call txlink_test,header-1g,link_header,414,+period=10))

$(eval $(call txlink_test,data-10g,link_data,421,+period=1))
$(eval $(call txlink_test,data-5g,link_data,422,+period=2))
$(eval $(call txlink_test,data-2g5,link_data,423,+period=4))
$(eval $(call txlink_test,data-1g,link_data,424,+period=10))

$(eval $(call txlink_test,mcrc-10g,link_mcrc,431,+period=1))
$(eval $(call txlink_test,mcrc-5g,link_mcrc,432,+period=2))
$(eval $(call txlink_test,mcrc-2g5,link_mcrc,433,+period=4))
$(eval $(call txlink_test,mcrc-1g,link_mcrc,434,+period=10))

$(eval $(call txlink_test,between-10g,link_between,441,+period=1))
$(eval $(call txlink_test,between-5g,link_between,442,+period=2))
$(eval $(call txlink_test,between-2g5,link_between,443,+period=4))
$(eval $(call txlink_test,between-1g,link_between,444,+period=10))

$(eval $(call txlink_test,continuation-header-10g,link_continuation_header,451,+period=1))
$(eval $(call txlink_test,continuation-header-5g,link_continuation_header,452,+period=2))
$(eval $(call txlink_test,continuation-header-2g5,link_continuation_header,453,+period=4))
$(eval $(call txlink_test,continuation-header-1g,link_continuation_header,454,+period=10))

$(eval $(call txlink_test,continuation-data-10g,link_continuation_data,461,+period=1))
$(eval $(call txlink_test,continuation-data-5g,link_continuation_data,462,+period=2))
$(eval $(call txlink_test,continuation-data-2g5,link_continuation_data,463,+period=4))
$(eval $(call txlink_test,continuation-data-1g,link_continuation_data,464,+period=10))

$(eval $(call txlink_test,fcs-10g,link_fcs,471,+period=1))
$(eval $(call txlink_test,fcs-5g,link_fcs,472,+period=2))
$(eval $(call txlink_test,fcs-2g5,link_fcs,473,+period=4))
$(eval $(call txlink_test,fcs-1g,link_fcs,474,+period=10))

$(eval $(call txlink_test,express-10g,link_express,481,+period=1))
$(eval $(call txlink_test,express-5g,link_express,482,+period=2))
$(eval $(call txlink_test,express-2g5,link_express,483,+period=4))
$(eval $(call txlink_test,express-1g,link_express,484,+period=10))

$(eval $(call txlink_test,hold-10g,link_hold,491,+period=1))
$(eval $(call txlink_test,hold-5g,link_hold,492,+period=2))
$(eval $(call txlink_test,hold-2g5,link_hold,493,+period=4))
$(eval $(call txlink_test,hold-1g,link_hold,494,+period=10))

$(eval $(call txlink_test,ipg-10g,link_ipg,501,+period=1))
$(eval $(call txlink_test,ipg-5g,link_ipg,502,+period=2))
$(eval $(call txlink_test,ipg-2g5,link_ipg,503,+period=4))
$(eval $(call txlink_test,ipg-1g,link_ipg,504,+period=10))

$(eval $(call txlink_test,flap-10g,link_flap,511,+period=1 +frames=300))
$(eval $(call txlink_test,flap-5g,link_flap,512,+period=2 +frames=200))
$(eval $(call txlink_test,flap-2g5,link_flap,513,+period=4 +frames=120))
$(eval $(call txlink_test,flap-1g,link_flap,514,+period=10 +frames=60))

$(eval $(call txlink_test,verify-10g,link_verify,521,+period=1))
$(eval $(call txlink_test,verify-5g,link_verify,522,+period=2))
$(eval $(call txlink_test,verify-2g5,link_verify,523,+period=4))
$(eval $(call txlink_test,verify-1g,link_verify,524,+period=10))
