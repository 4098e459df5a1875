[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D ERD_SIZE_SMALL erd_pkg.sv erd_phase_ring.sv erd_fifo.sv erd_kill_walker.sv erd_formal_reset.sv erd_kill_walker_prop.sv --top erd_kill_walker_prop
prep -top erd_kill_walker_prop

[files]
rtl/erd_pkg.sv
rtl/erd_phase_ring.sv
rtl/erd_fifo.sv
rtl/erd_kill_walker.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_kill_walker_prop.sv
