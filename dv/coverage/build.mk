# Compile step of a Verilator testbench, run in its output folder

include $(VM_PREFIX).mk

# Verilator inlines every test task of mms_tb into one coroutine of well over
# 100,000 lines of C++. At the default -Os that one file took about 5 minutes
# to compile here, and about 75 seconds at -O0. The testbench module waits on
# the clock most of the time, so we build it at -O0 and keep -Os for the design,
# the checkers and the model. The -Os precompiled header cannot be used at -O0,
# so these files read the plain header instead.
#
# With COV_SLOW_SIZE set (a size as find takes it, such as 4M), only the files
# of the slow module above that size are built at -O0. The replication bench
# keeps its test coroutine alone in one large file, while its monitors, which
# run at every edge, sit in the smaller ones.
ifneq ($(COV_SLOW_MODULE),)
ifneq ($(COV_SLOW_SIZE),)
COV_SLOW_OBJECTS := $(patsubst %.cpp,%.o,$(notdir $(shell find . -maxdepth 1 \
  -name '$(VM_PREFIX)_$(COV_SLOW_MODULE)__*.cpp' -size +$(COV_SLOW_SIZE))))
ifeq ($(COV_SLOW_OBJECTS),)
$(error no file of $(COV_SLOW_MODULE) is over $(COV_SLOW_SIZE))
endif
else
COV_SLOW_OBJECTS := $(VM_PREFIX)_$(COV_SLOW_MODULE)__%.o
endif
$(COV_SLOW_OBJECTS): OPT_FAST := -O0
$(COV_SLOW_OBJECTS): VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
endif
