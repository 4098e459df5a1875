rtl/erd_reset_sync.sv
rtl/erd_sync.sv
rtl/erd_fifo.sv
rtl/erd_sram_sp.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_2048x39.sv
dv/checkers/erd_fifo_chk.sv
dv/checkers/erd_sram_sp_chk.sv
dv/checkers/erd_bind_wrappers.sv
dv/unit/erd_wrappers_tb.sv
