rtl/erd_booth_recode.sv
rtl/erd_booth_pp.sv
rtl/erd_dadda_tree.sv
rtl/erd_prefix_add.sv
rtl/erd_booth_mul.sv
rtl/erd_product_chain.sv
dv/unit/erd_booth_mul_tb.sv
