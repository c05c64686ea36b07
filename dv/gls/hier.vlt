`verilator_config

// Each unit kept by synthesis is verilated on its own, which keeps the peak memory of the
// build to that of the largest unit.
hier_block -module "cal_*$cal_fce.u_*"
