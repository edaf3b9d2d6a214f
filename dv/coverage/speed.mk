# Compile step of one coverage testbench, run with -C in its Verilator output folder and PREFIX set
# to the model's prefix (Vtb_top).
include $(PREFIX).mk

OPT_FAST = -O1
OPT_GLOBAL = -O1

# C++ files over 2 MB hold the test processes, which run once; GCC takes minutes to optimize them,
# so they are compiled without optimization, and without the precompiled header, which holds only
# with the options it was made with
COLD_OBJECTS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +2000k))
$(COLD_OBJECTS): private OPT_FAST = -O0
$(COLD_OBJECTS): private VK_PCH_I_FAST =

# the cold objects take longest, so they are started first
.PHONY: cold
cold: $(COLD_OBJECTS)

# a testbench without such files is a unit testbench, whose runs take seconds, so it is compiled without
# optimization; that halves its compile and costs less run time than it saves
ifeq ($(COLD_OBJECTS),)
OPT_FAST = -O0
OPT_GLOBAL = -O0
endif
