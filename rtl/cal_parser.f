rtl/cal_parser_pkg.sv
rtl/cal_parser_l2.sv
rtl/cal_parser_ip.sv
rtl/cal_parser_hop.sv
rtl/cal_parser_transport.sv
rtl/cal_parser_l3.sv
rtl/cal_parser_chain.sv
rtl/cal_parser_walk.sv
rtl/cal_parser_l4.sv
rtl/cal_parser_fields.sv
rtl/cal_parser_build.sv
rtl/cal_parser_tail.sv
rtl/cal_parser.sv
