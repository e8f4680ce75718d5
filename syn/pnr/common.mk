# Layout settings that the blocks share, included by syn/pnr/<block>.mk

export PLATFORM = asap7

# Corners
# Setup and hold are checked at both corners, SS 0.63 V 100 C and FF 0.77 V
# 25 C. Steps that time one corner only use the slow one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The core is sized for 45% of the synthesized cell area. Hold buffers, the
# resizer's changes and the clock and reset trees bring the routed cell area
# to about half the core in the receive and transmit blocks.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62

# Reset timing
# The flow reads the constraints with the data-only exception of synthesis,
# because the reset net is one unbuffered net until placement. The hook takes
# the exception back from resizing on, where the reset tree is built. Resizing
# and detailed placement read the floorplan's constraints again, so the hook
# runs in each step up to clock tree synthesis, whose constraints all later
# steps read.
export MMS_TIME_DATA_ONLY = 1
export PRE_RESIZE_TCL = $(PNR_CONFIG_DIR)/time_resets.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_CONFIG_DIR)/time_resets.tcl
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)/time_resets.tcl

# Timing repair
# Hold is timed with a clock uncertainty of 10 ps, the skew part of the 50 ps
# that setup carries. The hook repeats the hold repair after clock tree
# synthesis with a limit of 60% new buffers, above the flow's 20%, for the
# fast corner. The margin of 5 ps keeps hold met through the small parasitic
# changes of detailed routing.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 5
export POST_CTS_TCL = $(PNR_CONFIG_DIR)/repair_hold.tcl

# Sign-off figures, written after extraction of the routed layout
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl

export NUM_CORES ?= $(shell nproc)
