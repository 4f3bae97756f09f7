# Compile the testbench top, which holds every test body, like the one-time code.
# Its coroutines are megabytes of C++ that gcc takes many minutes over at -O2,
# while the design's per-cycle code keeps OPT_FAST. The precompiled header must
# match the optimization level, so these objects take the one-time header.
PGT_TB_TOP_OBJS := $(filter $(VM_PREFIX)_pgt_tb_top__%,$(VK_OBJS_FAST))
$(PGT_TB_TOP_OBJS): override OPT_FAST = $(OPT_SLOW)
$(PGT_TB_TOP_OBJS): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(PGT_TB_TOP_OBJS): $(VK_PCH_H).slow.gch
