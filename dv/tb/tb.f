+incdir+dv/tb
+incdir+dv/tests
dv/model/erd_model_pkg.sv
-f dv/checkers/checkers.f
dv/tb/erd_tb_pkg.sv
dv/tb/erd_axis_source.sv
dv/tb/erd_axis_sink.sv
dv/tb/erd_axil_master.sv
dv/tb/erd_tod_model.sv
dv/tb/erd_tb_monitor.sv
dv/tb/erd_tb_scoreboard.sv
dv/tb/erd_tb_top.sv
--top-module erd_tb_top
