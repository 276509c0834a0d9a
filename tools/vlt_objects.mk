# Read after the makefile that Verilator writes, in the model folder.
VLT_OPT         ?= -O2
VLT_OPT_PROCESS ?= -O0

# The slow files (constructors, the first settle) keep Verilator's default, which
# does not optimise, because they run once.
override OPT_FAST   = $(VLT_OPT)
override OPT_GLOBAL = $(VLT_OPT)

# TESTBENCH PROCESSES
# Only a file that defines a coroutine counts. The scheduler file declares every one of
# them, and at -O0 it slowed every time step of a run.
VLT_PROCESS_OBJECTS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine .*{$$' *.cpp 2>/dev/null))
$(VLT_PROCESS_OBJECTS): override OPT_FAST = $(VLT_OPT_PROCESS)

# The precompiled header is built at VLT_OPT, and the compiler refuses it at another level
$(VLT_PROCESS_OBJECTS): override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
