# Layout of mms_frer in ASAP7 from the synthesized netlist

PNR_CONFIG_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_ROOT := $(realpath $(PNR_CONFIG_DIR)/../..)

export DESIGN_NAME = mms_frer

# Netlist and constraints
export SYNTH_NETLIST_FILES ?= $(PROJECT_ROOT)/build/syn/mms_frer.v
export SDC_FILE = $(PROJECT_ROOT)/syn/mms_frer.sdc

# Register-file macros
# The twenty 128 x 64 register files of the receive and send buffers. The
# platform has no layout of them, so the GDS merge leaves their cells empty.
# Their one Liberty view serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Macro columns and ports
# The outer register-file columns stand on the left and right core edges,
# so the ports go on the top and bottom edges.
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/mms_frer_macros.tcl
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*

include $(PNR_CONFIG_DIR)/common.mk
