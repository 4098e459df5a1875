[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang erd_pkg.sv erd_verdict_wheel.sv erd_formal_reset.sv erd_verdict_wheel_prop.sv --top erd_verdict_wheel_prop
prep -top erd_verdict_wheel_prop

[files]
rtl/erd_pkg.sv
rtl/erd_verdict_wheel.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_verdict_wheel_prop.sv
