# Synthesis command line, included by syn/rules.mk after tools.mk

SYN_SCRIPT := tools/synth.tcl
SYN_REPORT := python3 tools/synth_report.py
SYN_THREADS ?= 2

# Share of the clock period that synthesis aims at, 1 unless a block names
# its own. The frame replication and elimination block is over 70,000 cells,
# where the report's wire load, taken from the whole area, is well above
# gatesyn's own estimate. Aimed at the full period it met that estimate and
# missed the report by up to 0.7 ns on high fan-out nets.
SYN_AIM_mms_frer := 0.9

# The transmit block, aimed at the full period, met the estimate but its
# report landed anywhere from -120 to +118 ps as the design changed, because
# gatesyn gives up all spare time beyond its own estimate for area. At 96% a
# change in the gate list alone moved the report to -44.9 ps on an input port
# path into the express buffer, with +142 ps estimated. Aimed at 94% it keeps a
# margin for that difference at about the same area.
SYN_AIM_mms_tx := 0.94

# $(call syn_run,TOP,FILELIST,SDC,OUTDIR,RESET,LIBS): netlist and reports into OUTDIR, log on stdout
syn_run = MMS_SYN_AIM=$(or $(SYN_AIM_$(1)),1) $(SYN) $(SYN_SCRIPT) $(1) $(2) $(3) $(4) $(SYN_THREADS) $(5) $(6)

# $(call syn_read,LOG,TOP,SUMMARY): figures and worst paths from the log, fails on negative slack or an unread section
syn_read = $(SYN_REPORT) --log $(1) --top $(2) --summary $(3)
