# Optimization of the testbench top

# Find the files of test bodies. The tests are coroutines, megabytes of C++ that gcc is slow
# over at -O2 and that do little work a cycle. The design is inlined into the same top, so a
# file that also holds a per-cycle function (_act_, _nba_ or _ico_) keeps OPT_FAST.
PGT_TB_TOP_SOURCES := $(wildcard $(VM_PREFIX)_pgt_tb_top__[0-9]*.cpp)
PGT_TB_COROUTINE_SOURCES := $(if $(PGT_TB_TOP_SOURCES),$(shell grep -l '^VlCoroutine ' $(PGT_TB_TOP_SOURCES)))
PGT_TB_TEST_SOURCES := $(if $(PGT_TB_COROUTINE_SOURCES),$(shell grep -L \
  '^void $(VM_PREFIX)_pgt_tb_top___\(act\|nba\|ico\)_' $(PGT_TB_COROUTINE_SOURCES)))
PGT_TB_TOP_OBJS := $(filter $(PGT_TB_TEST_SOURCES:.cpp=.o),$(VK_OBJS_FAST))

# Compile them like the one-time code, with the one-time header, because the precompiled
# header must match the optimization level
$(PGT_TB_TOP_OBJS): override OPT_FAST = $(OPT_SLOW)
$(PGT_TB_TOP_OBJS): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(PGT_TB_TOP_OBJS): $(VK_PCH_H).slow.gch
