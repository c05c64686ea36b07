[tasks]
set0
set257
set511

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
set0: read_slang -D CAL_FORMAL_WATCH_SET=0 --top cal_cache_state cal_pkg.sv cal_cache_pkg.sv cal_cache_state_bank.sv cal_cache_state.sv cal_cache_state_formal.sv
set257: read_slang -D CAL_FORMAL_WATCH_SET=257 --top cal_cache_state cal_pkg.sv cal_cache_pkg.sv cal_cache_state_bank.sv cal_cache_state.sv cal_cache_state_formal.sv
set511: read_slang -D CAL_FORMAL_WATCH_SET=511 --top cal_cache_state cal_pkg.sv cal_cache_pkg.sv cal_cache_state_bank.sv cal_cache_state.sv cal_cache_state_formal.sv
prep -top cal_cache_state

[files]
rtl/cal_pkg.sv
rtl/cal_cache_pkg.sv
rtl/cal_cache_state_bank.sv
rtl/cal_cache_state.sv
dv/formal/cal_cache_state_formal.sv
