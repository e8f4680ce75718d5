# Two replication blocks end to end: joined by path models, and through transmit and receive blocks

FRLB_FILELIST := dv/frer/loopback/mms_frlb.f
FRSYS_FILELIST := dv/frer/loopback/mms_frsys.f

# $(call frlb_test,NAME,SEED,PLUSARGS): one loopback target, both blocks started from a random register state
define frlb_test
TESTS += test-frer-loopback-$(1)
.PHONY: test-frer-loopback-$(1)
test-frer-loopback-$(1): $$(TB_DPI)
	$$(call sim_run,$$(FRLB_FILELIST),mms_frlb,$(2),$$(TB_DPI),+seed=$(2) +name=frer-loopback-$(1) $(3) $$(call sim_random_state,$(2),mms_frer))
endef

$(eval $(call frlb_test,clean,801,+frames=300 +loss=0 +bad=0 +double=0 +strict))
$(eval $(call frlb_test,loss,802,+frames=400 +delay_a=0:20 +delay_b=0:20))
$(eval $(call frlb_test,skew,803,+frames=400 +delay_a=0:10 +delay_b=200:260 +loss=10 +bad=10))
$(eval $(call frlb_test,lag,808,+frames=400 +unmatched=0 +delay_a=0:10 +delay_b=1200:1260 +victim=1 +loss=10 +bad=10 +double=10 +strict))
$(eval $(call frlb_test,reorder,804,+frames=400 +delay_a=0:40 +delay_b=20:60 +reorder=10))
$(eval $(call frlb_test,long,805,+frames=120 +long=40 +delay_a=0:100 +delay_b=0:100))
$(eval $(call frlb_test,full-long,807,+frames=60 +long=100 +unmatched=0 +host_gap=0 +delay_a=0 +delay_b=300 +loss=5 +bad=5 +double=0))
$(eval $(call frlb_test,backpressure,806,+frames=300 +ready=70 +egress_ready=80 +gap=10 +host_gap=240 +streams=8))

TESTS += test-frer-system
.PHONY: test-frer-system
test-frer-system: $(TB_DPI)
	$(call sim_run,$(FRSYS_FILELIST),mms_frsys,811,$(TB_DPI),+seed=811 +name=frer-system +frames=200 +long=10 +delay_a=4 +delay_b=60 +loss=8 +bad=8 $(call sim_random_state,811,mms_frer))

TESTS += test-frer-system-long
.PHONY: test-frer-system-long
test-frer-system-long: $(TB_DPI)
	$(call sim_run,$(FRSYS_FILELIST),mms_frsys,812,$(TB_DPI),+seed=812 +name=frer-system-long +frames=100 +long=40 +delay_a=30 +delay_b=2 +loss=10 +bad=10 $(call sim_random_state,812,mms_frer))
