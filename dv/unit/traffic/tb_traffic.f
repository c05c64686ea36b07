--top-module tb_traffic
rtl/cal_pkg.sv
dv/tb/cal_frame_pkg.sv
dv/tb/traffic/cal_traffic_pkg.sv
dv/unit/traffic/tb_traffic.sv
