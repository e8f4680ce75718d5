# Synthesis command line, included by syn/rules.mk after tools.mk

SYN_SCRIPT := tools/synth.tcl
SYN_REPORT := python3 tools/synth_report.py
SYN_THREADS ?= 2

# $(call syn_run,TOP,FILELIST,SDC,OUTDIR,RESET,LIBS): netlist and reports into OUTDIR, log on stdout
syn_run = $(SYN) $(SYN_SCRIPT) $(1) $(2) $(3) $(4) $(SYN_THREADS) $(5) $(6)

# $(call syn_read,LOG,TOP,SUMMARY): figures and worst paths from the log, fails on negative slack or an unread section
syn_read = $(SYN_REPORT) --log $(1) --top $(2) --summary $(3)
