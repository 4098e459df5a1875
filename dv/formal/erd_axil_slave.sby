[options]
mode prove

[engines]
abc pdr

[script]
read_slang erd_pkg.sv erd_axil_slave.sv erd_formal_reset.sv erd_axil_slave_prop.sv --top erd_axil_slave_prop
prep -top erd_axil_slave_prop

[files]
rtl/erd_pkg.sv
rtl/erd_axil_slave.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_axil_slave_prop.sv
