[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D ERD_SIZE_FORMAL erd_pkg.sv erd_phase_ring.sv erd_axil_slave.sv erd_regs.sv erd_formal_reset.sv erd_regs_prop.sv --top erd_regs_prop
prep -top erd_regs_prop

[files]
rtl/erd_pkg.sv
rtl/erd_phase_ring.sv
rtl/erd_axil_slave.sv
rtl/erd_regs.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_regs_prop.sv
