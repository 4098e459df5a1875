[tasks]
lookup
query

[options]
mode prove

[engines]
abc pdr

[script]
read_slang erd_pkg.sv erd_fwd_history.sv erd_fwd_history_prop.sv --top erd_fwd_history_prop -G DEPTH=4
prep -top erd_fwd_history_prop
lookup: chformal -assert -remove c:superseded_a
query: chformal -assert -remove c:lookup_*

[files]
rtl/erd_pkg.sv
rtl/erd_fwd_history.sv
dv/formal/erd_fwd_history_prop.sv
