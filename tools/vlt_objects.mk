# Read after the makefile that Verilator writes, in the model folder.
VLT_OPT         ?= -O2
VLT_OPT_BIG     ?= -O0
VLT_BIG_KB      ?= 4096

override OPT_FAST   = $(VLT_OPT)
override OPT_SLOW   = $(VLT_OPT)
override OPT_GLOBAL = $(VLT_OPT)

# LARGE FILES
VLT_BIG_OBJECTS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +$(VLT_BIG_KB)k))
$(VLT_BIG_OBJECTS): override OPT_FAST = $(VLT_OPT_BIG)
$(VLT_BIG_OBJECTS): override OPT_SLOW = $(VLT_OPT_BIG)
# The precompiled header is built at VLT_OPT, and the compiler refuses it at another level
$(VLT_BIG_OBJECTS): override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
$(VLT_BIG_OBJECTS): override VK_PCH_I_SLOW = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
