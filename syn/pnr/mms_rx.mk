# Layout of mms_rx in ASAP7 from the synthesized netlist

PNR_CONFIG_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_ROOT := $(realpath $(PNR_CONFIG_DIR)/../..)

export DESIGN_NAME = mms_rx

# Netlist and constraints
export SYNTH_NETLIST_FILES ?= $(PROJECT_ROOT)/build/syn/mms_rx.v
export SDC_FILE = $(PROJECT_ROOT)/syn/mms_rx.sdc

include $(PNR_CONFIG_DIR)/common.mk
