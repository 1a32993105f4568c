# C++ OPTIMIZATION
# Read by the make that Verilator runs in each build folder, after its own makefiles.
OPT_FAST := -O2
OPT_SLOW := -O0
OPT_GLOBAL := -O2

# Test sequences run once per test and hold most of the C++,
# so -Og cuts their compile time about fourfold. Their files skip the precompiled
# header, which only matches the -O2 files. The settings are private so that the
# header, a prerequisite of every fast object, is still built at -O2.
VLT_LIGHT_SOURCES := $(shell grep -l -e '_eval_initial__TOP__Vtiming' $(VM_PREFIX)*.cpp)
$(VLT_LIGHT_SOURCES:.cpp=.o): private OPT_FAST := -Og
$(VLT_LIGHT_SOURCES:.cpp=.o): private VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
