[tasks]
client
merge

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang erd_pkg.sv erd_fifo.sv erd_egress_skid.sv erd_formal_reset.sv erd_egress_skid_prop.sv --top erd_egress_skid_prop
prep -top erd_egress_skid_prop
client: chformal -assert -remove c:cancel_* c:merge_* c:record_* c:stall_* c:client_wait_*
merge: chformal -assert -remove c:token_*

[files]
rtl/erd_pkg.sv
rtl/erd_fifo.sv
rtl/erd_egress_skid.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_egress_skid_prop.sv
