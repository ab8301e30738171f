# =============================================================================
# sim_opt.mk : testbench coroutine files compiled without optimization
# =============================================================================
# Read by the make that Verilator runs in the build folder, after the model's
# own makefile. Verilator emits a testbench initial block, with every task it
# calls inlined, as one coroutine of up to 200,000 lines, which gcc takes many
# minutes to optimize and which runs only once. Files that hold a coroutine
# are compiled at the slow level and with the slow precompiled header, whose
# flags they then match. The model code in the other files keeps OPT_FAST.

COROUTINE_OBJS := $(patsubst %.cpp,%.o,$(filter-out %__Slow.cpp,\
                  $(shell grep -l '^VlCoroutine' $(VM_PREFIX)*.cpp 2>/dev/null)))

$(COROUTINE_OBJS): $(VK_PCH_H).slow.gch
$(COROUTINE_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(COROUTINE_OBJS): private override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
