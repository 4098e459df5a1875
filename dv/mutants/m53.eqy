# Every register starts at zero on both sides, reset is held low in the first cycle and rst_n is
# free after that, as in m34.eqy.

[gold]
read_slang -D ERD_SIZE_SMALL gold/rtl/erd_pkg.sv gold/rtl/erd_phase_ring.sv gold/rtl/erd_fifo.sv gold/rtl/erd_kill_walker.sv --top erd_kill_walker_seen <<EOT
module erd_kill_walker_seen
  import erd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               kill_walker_rise,
    input  logic                               kill_walker_any_q,
    output logic                               kill_ingress_visit_valid_q,
    output visit_t                             kill_ingress_visit_q,
    input  logic                               kill_walker_visit_taken,
    input  logic                               kill_walker_write_taken,
    output logic                               kill_otable_visit_generation_q,
    input  logic                               otable_kill_visit_valid_l5,
    input  logic                               otable_kill_visit_mark_l5,
    input  order_entry_t                       otable_kill_visit_entry_l5,
    input  logic         [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input  logic                               otable_kill_rewalk_l5,
    output logic                               kill_ingress_cancel_valid,
    output order_beat0_t                       kill_ingress_cancel_record,
    input  logic                               ingress_kill_cancel_ready,
    output logic                               kill_regs_walking_q
);
  logic started_q;
  logic reset_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  erd_kill_walker u_kill_walker (
      .clk                           (clk),
      .rst_n                         (reset_n),
      .kill_walker_rise              (kill_walker_rise),
      .kill_walker_any_q             (kill_walker_any_q),
      .kill_ingress_visit_valid_q    (kill_ingress_visit_valid_q),
      .kill_ingress_visit_q          (kill_ingress_visit_q),
      .kill_walker_visit_taken       (kill_walker_visit_taken),
      .kill_walker_write_taken       (kill_walker_write_taken),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready),
      .kill_regs_walking_q           (kill_regs_walking_q)
  );
endmodule
EOT
prep -top erd_kill_walker_seen
flatten
setundef -init -zero

[gate]
read_slang -D ERD_SIZE_SMALL gate/rtl/erd_pkg.sv gate/rtl/erd_phase_ring.sv gate/rtl/erd_fifo.sv gate/rtl/erd_kill_walker.sv --top erd_kill_walker_seen <<EOT
module erd_kill_walker_seen
  import erd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               kill_walker_rise,
    input  logic                               kill_walker_any_q,
    output logic                               kill_ingress_visit_valid_q,
    output visit_t                             kill_ingress_visit_q,
    input  logic                               kill_walker_visit_taken,
    input  logic                               kill_walker_write_taken,
    output logic                               kill_otable_visit_generation_q,
    input  logic                               otable_kill_visit_valid_l5,
    input  logic                               otable_kill_visit_mark_l5,
    input  order_entry_t                       otable_kill_visit_entry_l5,
    input  logic         [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input  logic                               otable_kill_rewalk_l5,
    output logic                               kill_ingress_cancel_valid,
    output order_beat0_t                       kill_ingress_cancel_record,
    input  logic                               ingress_kill_cancel_ready,
    output logic                               kill_regs_walking_q
);
  logic started_q;
  logic reset_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  erd_kill_walker u_kill_walker (
      .clk                           (clk),
      .rst_n                         (reset_n),
      .kill_walker_rise              (kill_walker_rise),
      .kill_walker_any_q             (kill_walker_any_q),
      .kill_ingress_visit_valid_q    (kill_ingress_visit_valid_q),
      .kill_ingress_visit_q          (kill_ingress_visit_q),
      .kill_walker_visit_taken       (kill_walker_visit_taken),
      .kill_walker_write_taken       (kill_walker_write_taken),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready),
      .kill_regs_walking_q           (kill_regs_walking_q)
  );
endmodule
EOT
prep -top erd_kill_walker_seen
flatten
setundef -init -zero

[options]
insbuf off

# Only ports are matched, so revisit_q is proved in one partition with the count that guards it.
[match erd_kill_walker_seen]
nodefault
gold-match clk
gold-match rst_n
gold-match kill_*
gold-match ingress_*
gold-match otable_*

[partition erd_kill_walker_seen]
merge *

[strategy pdr]
use sby
xprop off
engine abc &get; &scorr -F 4; &put; dc2; orpos; pdr
