# Read after the Verilator makefile of the top-level testbench.

# The $root files hold the test tasks, which are inlined into a few coroutines of up to about 180,000
# lines. gcc needs many minutes and several gigabytes to optimize those, and they run a few steps per
# clock, so they are compiled like the code that runs once, with its precompiled header.
TB_ROOT_OBJS := $(filter $(VM_PREFIX)___024root__%.o,$(VK_OBJS_FAST))

$(TB_ROOT_OBJS): override OPT_FAST = $(OPT_SLOW)
$(TB_ROOT_OBJS): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_ROOT_OBJS): $(VK_PCH_H).slow.gch
