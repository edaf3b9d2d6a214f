# Compile step of one coverage testbench, run with -C in its Verilator output folder and PREFIX set
# to the model's prefix (Vtb_top).
include $(PREFIX).mk

OPT_FAST = -O1
OPT_GLOBAL = -O1

# C++ files over 2 MB hold the test processes, which run once; GCC takes minutes to optimize them,
# so they are compiled without optimization. They take the precompiled header of the slow files,
# which is made without optimization too, because GCC uses a header only with the options it was
# made with. Verilator groups small files into files that include them, so a file is cold when it
# or a file it includes is over 2 MB.
COLD_OBJECTS := $(shell for name in $(VM_FAST) $(VM_SLOW); do \
	  for part in $$name.cpp $$(sed -n 's/^.include "\(.*\.cpp\)"$$/\1/p' $$name.cpp); do \
	    if [ $$(wc -c < $$part) -gt 2048000 ]; then echo $$name.o; break; fi; \
	  done; \
	done)
$(COLD_OBJECTS): private OPT_FAST = $(OPT_SLOW)
$(COLD_OBJECTS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(COLD_OBJECTS): $(VK_PCH_H).slow.gch

# the cold objects take longest, so they are started first
.PHONY: cold
cold: $(COLD_OBJECTS)

# a testbench without such files is a unit testbench, whose runs take seconds, so it is compiled without
# optimization; that halves its compile and costs less run time than it saves
ifeq ($(COLD_OBJECTS),)
OPT_FAST = -O0
OPT_GLOBAL = -O0
endif
