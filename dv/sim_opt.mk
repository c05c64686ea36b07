# Read by the make run that Verilator starts for a testbench build, after its own makefile.

# Every test file of the top-level testbench is a class with generated files of its own. They
# hold stimulus code only, so they are built without optimization and without the precompiled
# header, which is made for -Os.
Vtb_fce_tb_fce__03a__03acal_tests_%.o: OPT_FAST = -O0
Vtb_fce_tb_fce__03a__03acal_tests_%.o: VK_PCH_I_FAST = -include $(VK_PCH_H)

# The fragment table testbench runs all its tests from one initial process, and gcc needs most
# of an hour for that function at -Os. The first generated file of its root holds the function
# and little else, so it is built the same way.
Vtb_frag___024root__0.o: OPT_FAST = -O0
Vtb_frag___024root__0.o: VK_PCH_I_FAST = -include $(VK_PCH_H)
