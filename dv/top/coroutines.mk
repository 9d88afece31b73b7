# =============================================================================
# coroutines.mk : testbench coroutines of a Verilator build at -O0
# =============================================================================
# Read by make after the generated Vtb_top.mk, with the C++ files ungrouped
# (--output-groups 0). The test sequence of the initial block is one
# coroutine of over 50,000 lines, and gcc spends minutes at -O1 on each of
# its two largest files. Every file that defines a coroutine compiles at the
# level of the slow files and with their precompiled header, whose flags
# must match.

VK_COROUTINE_OBJS := $(addsuffix .o,$(basename $(shell grep -l '^VlCoroutine' \
                       $(addsuffix .cpp,$(VM_CLASSES_FAST)) /dev/null)))

$(VK_COROUTINE_OBJS): override OPT_FAST := $(OPT_SLOW)
$(VK_COROUTINE_OBJS): VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(VK_COROUTINE_OBJS): $(VK_PCH_H).slow.gch
