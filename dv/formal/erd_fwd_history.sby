[tasks]
port0
port1

[options]
mode prove

[engines]
abc pdr

[script]
port0: read_slang erd_pkg.sv erd_fwd_history.sv erd_fwd_history_prop.sv --top erd_fwd_history_prop -G DEPTH=4 -G CHECK_PORT=0
port1: read_slang erd_pkg.sv erd_fwd_history.sv erd_fwd_history_prop.sv --top erd_fwd_history_prop -G DEPTH=4 -G CHECK_PORT=1
prep -top erd_fwd_history_prop

[files]
rtl/erd_pkg.sv
rtl/erd_fwd_history.sv
dv/formal/erd_fwd_history_prop.sv
