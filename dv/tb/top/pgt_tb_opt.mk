# Compile the testbench top, which holds every test body, like the one-time code.
# Its coroutines are megabytes of C++ that gcc takes many minutes over at -O2,
# while the design's per-cycle code keeps OPT_FAST. The precompiled header must
# match the optimization level, so these objects take the one-time header.
$(VM_PREFIX)_pgt_tb_top__%.o: override OPT_FAST = $(OPT_SLOW)
$(VM_PREFIX)_pgt_tb_top__%.o: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(VM_PREFIX)_pgt_tb_top__%.o: $(VK_PCH_H).slow.gch
