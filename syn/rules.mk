# Synthesis and timing of one block at the slow corner, outside CI (SYN_TOP=mms_rx, mms_tx or mms_frer)

include tools/synth.mk

SYN_TOP ?= mms_rx
SYN_FILELIST ?= rtl/$(SYN_TOP).f
SYN_SDC ?= syn/$(SYN_TOP).sdc
SYN_RESET := rst_n
SYN_OUT := build/syn

# ASAP7 slow corner (SS), regular threshold, NLDM
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Register-file macros, black boxes timed by their Liberty view. That view
# gives times in ns and loads in pF, and the first library read sets the
# units, so the macros come after the standard cells.
SYN_MACRO_LIBS_mms_frer := $(SYN_LIB_DIR)/fakeregfile_128x64.lib
SYN_LIBS += $(SYN_MACRO_LIBS_$(SYN_TOP))

.PHONY: synth

synth:
	@mkdir -p $(SYN_OUT)
	@for lib in $(SYN_LIBS); do [ -f $$lib ] || { echo "synth: missing library $$lib"; exit 1; }; done
	@for file in $$(grep -v '^+' $(SYN_FILELIST)); do [ -f $$file ] || { echo "synth: missing source $$file"; exit 1; }; done
	MMS_TIME_DATA_ONLY=1 $(call syn_run,$(SYN_TOP),$(SYN_FILELIST),$(SYN_SDC),$(SYN_OUT),$(SYN_RESET),$(SYN_LIBS)) \
	  > $(SYN_OUT)/$(SYN_TOP).log 2>&1 || { tail -n 30 $(SYN_OUT)/$(SYN_TOP).log; echo "synth: synthesis FAILED"; exit 1; }
	$(call syn_read,$(SYN_OUT)/$(SYN_TOP).log,$(SYN_TOP),$(SYN_OUT)/$(SYN_TOP).summary)
