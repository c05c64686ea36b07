# Read by the make run that Verilator starts for a testbench build, after its own makefile.

# The top-level testbench inlines every test task into its one initial process, and gcc needs
# most of an hour for that function at -Os. It holds stimulus code only, so its file is built
# without optimization and without the precompiled header, which is made for -Os.
%_tb_fce__0.o: OPT_FAST = -O0
%_tb_fce__0.o: VK_PCH_I_FAST = -include $(VK_PCH_H)
