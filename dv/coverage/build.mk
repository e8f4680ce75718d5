# Compile step of a Verilator testbench, run in its output folder

include $(VM_PREFIX).mk

# Verilator inlines every test task of mms_tb into one coroutine of well over
# 100,000 lines of C++. At the default -Os that one file took about 5 minutes
# to compile here, and about 75 seconds at -O0. The testbench module waits on
# the clock most of the time, so we build it at -O0 and keep -Os for the design,
# the checkers and the model. The -Os precompiled header cannot be used at -O0,
# so these files read the plain header instead.
ifneq ($(COV_SLOW_MODULE),)
$(VM_PREFIX)_$(COV_SLOW_MODULE)__%.o: OPT_FAST := -O0
$(VM_PREFIX)_$(COV_SLOW_MODULE)__%.o: VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
endif
