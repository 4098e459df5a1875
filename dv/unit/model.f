rtl/erd_pkg.sv
dv/model/erd_model_pkg.sv
dv/model/erd_model_selftest.sv
