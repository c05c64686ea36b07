# Read by the make run that Verilator starts for a testbench build, after its own makefile.

# Every test file of the top-level testbench is a class with generated files of its own. They
# hold stimulus code only, so they are built without optimization, like the cold code, and take
# the precompiled header that Verilator makes for the cold code. gcc refuses a precompiled
# header made at another optimization level, and without one every such file spent 3 to 4 s of
# CPU reading the headers of the whole testbench.
CAL_TEST_OBJS := $(filter Vtb_fce_tb_fce__03a__03acal_tests_%.o,$(VK_OBJS_FAST))

$(CAL_TEST_OBJS): OPT_FAST = $(OPT_SLOW)
$(CAL_TEST_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(CAL_TEST_OBJS): $(VK_PCH_H).slow.gch
