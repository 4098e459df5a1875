[options]
mode prove

[engines]
abc pdr

[script]
read_slang erd_pkg.sv erd_fifo.sv erd_formal_reset.sv erd_fifo_prop.sv --top erd_fifo_prop -G DEPTH=4 -G WIDTH=4
prep -top erd_fifo_prop

[files]
rtl/erd_pkg.sv
rtl/erd_fifo.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_fifo_prop.sv
