# Run from the repository root: eqy -f -d <work folder> dv/mutants/m39.eqy
[gold]
read_slang -D ERD_SIZE_SMALL rtl/erd_pkg.sv rtl/erd_phase_ring.sv rtl/erd_booth_recode.sv rtl/erd_booth_pp.sv rtl/erd_dadda_tree.sv rtl/erd_prefix_add.sv rtl/erd_refill_mul.sv rtl/erd_token_buckets.sv --top erd_token_buckets
prep -top erd_token_buckets

[gate]
exec -- sh -c "sed '314s/if (phase_one_hot_q\[PHASE_L3\]) begin/if (1'\\''b1) begin/' rtl/erd_token_buckets.sv > /tmp/erd_token_buckets_m39.sv"
exec -- grep -q -F "if (1'b1) begin" /tmp/erd_token_buckets_m39.sv
read_slang -D ERD_SIZE_SMALL rtl/erd_pkg.sv rtl/erd_phase_ring.sv rtl/erd_booth_recode.sv rtl/erd_booth_pp.sv rtl/erd_dadda_tree.sv rtl/erd_prefix_add.sv rtl/erd_refill_mul.sv /tmp/erd_token_buckets_m39.sv --top erd_token_buckets
prep -top erd_token_buckets

# The take register and the phase ring stay unmatched, so the partition that writes the levels
# carries the phase order that makes the stuck enable harmless.
[match *]
gold-nomatch level_taken_l4
gate-nomatch level_taken_l4
gold-nomatch u_phase_ring.*
gate-nomatch u_phase_ring.*

[strategy sby]
use sby
depth 12
engine smtbmc bitwuzla
