[gold]
read_slang -D ERD_SIZE_SMALL gold/rtl/erd_pkg.sv gold/rtl/erd_phase_ring.sv gold/rtl/erd_booth_recode.sv gold/rtl/erd_booth_pp.sv gold/rtl/erd_dadda_tree.sv gold/rtl/erd_prefix_add.sv gold/rtl/erd_refill_mul.sv gold/rtl/erd_token_buckets.sv --top erd_token_buckets
prep -top erd_token_buckets

[gate]
read_slang -D ERD_SIZE_SMALL gate/rtl/erd_pkg.sv gate/rtl/erd_phase_ring.sv gate/rtl/erd_booth_recode.sv gate/rtl/erd_booth_pp.sv gate/rtl/erd_dadda_tree.sv gate/rtl/erd_prefix_add.sv gate/rtl/erd_refill_mul.sv gate/rtl/erd_token_buckets.sv --top erd_token_buckets
prep -top erd_token_buckets

# INITIAL STATE
# Both designs start in the state that rst_n sets and rst_n is then held high, so the proof
# covers a reset at power-up but no later reset. Flops without reset start unknown, read by eqy
# as X on the gold side and as any value on the gate side.
[script]
flatten
opt_dff -keepdc
sim -clock clk -resetn rst_n -rstlen 1 -n 0 -w
cd erd_token_buckets
delete -port rst_n
connect -set rst_n 1'1
cd ..
opt_clean
opt_dff -keepdc
opt_clean

# level_taken_l4 agrees with the gold register only through the phase order, so it is not a
# match point.
[match *]
gold-nomatch level_taken_l4
gate-nomatch level_taken_l4

[collect *]
join *

# The write-back partition gets the gold phase ring and level_kept_l3, because the stuck enable
# is harmless only while level_kept_l3 changes at phase 2 and level_taken_l4 is read at phase 0.
[partition *]
amend u_phase_ring.phase_one_hot_q,phase_one_hot_q,account_elapsed,level_kept_l3 level_written_l4

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
