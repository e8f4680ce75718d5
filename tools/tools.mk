# Commands of the simulator, synthesis, router and equivalence checker

SIM := poppy sim
SIM_SEED := --seed
SIM_TOP := --top
SIM_DPI := -sv_lib
SIM_NO_ASSERT := --no-assert

# $(call sim_run,FILELIST,TOP,SEED,DPI_LIB,EXTRA): compile and run in one step
sim_run = $(SIM) -f $(1) $(SIM_TOP) $(2) $(SIM_SEED) $(3) $(if $(4),$(SIM_DPI) $(basename $(4))) $(5)

# $(call sim_random_state,SEED,MODULE): start MODULE's registers from random values
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

SYN := gatesyn
EQ := eqcheck
PNR := laypnr

SYN_LINT_RULES := --rules chip --no-latches

# $(call syn_lint,FILELIST,TOP,MODELS,MACROS): read the design as synthesis does and refuse latches, loops, undriven and multiply driven nets.
# MODELS are simulation models of macros, read as trusted and not judged, and the MACROS stay black boxes.
syn_lint = $(SYN) lint --top $(2) $(SYN_LINT_RULES) $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4)) -f $(1)
