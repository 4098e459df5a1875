[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang erd_pkg.sv erd_fwd_history.sv erd_formal_reset.sv erd_fwd_history_prop.sv --top erd_fwd_history_prop -G DEPTH=4
prep -top erd_fwd_history_prop

[files]
rtl/erd_pkg.sv
rtl/erd_fwd_history.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_fwd_history_prop.sv
