# Read by the make run of each coverage build beside the makefile that Verilator writes.
# A generated file over 8 MB holds the timed initial blocks of a top-level testbench as a few
# huge coroutines, which took GCC 45 processor minutes at -O1. Such a file compiles at -O0,
# the rest of the build at the level of the build command.
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(notdir $(shell find . -maxdepth 1 -name '*.cpp' -size +8M)))
ifneq ($(LARGE_OBJECTS),)
$(LARGE_OBJECTS): override OPT_FAST = -O0
endif
