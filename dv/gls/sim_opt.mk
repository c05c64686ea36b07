# Read after dv/sim_opt.mk by the make run of the gate-level testbench build.
OPT_FAST = -O1
