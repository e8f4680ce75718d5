# Layout of mms_rx in ASAP7 from the synthesized netlist

PNR_CONFIG_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = mms_rx

# Floorplan
# The core is sized for 45% of the synthesized cell area. Hold repair adds
# about 40% to that area at the current constraints, and the reset and clock
# trees need room as well.
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.62

include $(PNR_CONFIG_DIR)/common.mk
