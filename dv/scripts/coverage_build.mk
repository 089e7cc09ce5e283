# Extra rules for the C++ build of a Verilator coverage model, read after its own makefile

# The release bench's main process becomes one coroutine of about 136,000
# lines, which gcc takes a quarter of an hour to optimize. Files over 4 MB are
# built without optimization, because such code runs once. They include the
# plain header, since the precompiled one holds the optimized build's flags.
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJECTS): private override OPT_FAST = -O0
$(LARGE_OBJECTS): private override VK_PCH_I_FAST = -include $(VK_PCH_H)
