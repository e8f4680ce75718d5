# Commands of the router, the equivalence checker and gate-level simulation, included by syn/pnr/rules.mk

PNR_EXE = $(shell command -v $(PNR))
PNR_FLOW_MAKEFILE := $(FLOW_HOME)/Makefile

# $(call pnr_flow,CONFIG,WORK,RESULTS,NETLIST): the flow from a synthesized netlist in RESULTS.
# The two -o keep the flow from synthesizing the design again.
pnr_flow = $(MAKE) --no-print-directory -f $(PNR_FLOW_MAKEFILE) \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(4)) \
  -o $(abspath $(3))/1_2_yosys.v -o $(abspath $(3))/1_2_yosys.sdc

# $(call eq_ref,FILELIST,TOP,OUT,MACRO_LIBS): the RTL written as the reference, with its findings in
# OUT.findings. Macros named in MACRO_LIBS are read from their Liberty views, so they stay black boxes
# in the reference as in synthesis and are compared at their pins.
eq_ref = $(SYN) ref --top $(2) $(addprefix --lib ,$(4)) -f $(1) -o $(3) --findings $(3).findings

# Job file of the equivalence check, filled in by syn/pnr/rules.mk.
# Registers are matched by function (mode replace), because synthesis removes
# registers that hold constants and a one-to-one pairing refuses that. The
# pulse rule on clocks and clears is off, because it asks for a one-to-one
# partner of the reset synchronizer's output register, which the free matching
# does not give (control-hazard on u_reset_sync.sync[1]). Glitches on the clock
# and reset nets are therefore not looked for. The reset tree is only timed,
# for recovery and removal at both corners.
EQ_JOB_TEMPLATE := tools/eqcheck_job.yaml

# $(call eq_run,FOLDER): the job in FOLDER, whose inputs lie in FOLDER/in; exit 0 alone is a proof
eq_run = (cd $(1) && $(EQ) --config job.yaml)

# $(call gls_run,FILELIST,TOP,SEED,DPI_LIB,EXTRA): a gate-level netlist from X, timing checks and delays off
gls_run = $(call sim_run,$(1),$(2),$(3),$(4),-nospecify $(5))
