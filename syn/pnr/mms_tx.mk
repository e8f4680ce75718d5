# Layout of mms_tx in ASAP7 from the synthesized netlist

PNR_CONFIG_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = mms_tx

# Floorplan
# Sized as the receive block, whose cell count and register share are close
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.62

include $(PNR_CONFIG_DIR)/common.mk
