# Every register starts at zero on both sides, reset is held low in the first cycle and rst_n is
# free after that, as in m34.eqy.
# The token buckets are a stub on both sides. None of their inputs comes from the kill bits or the
# walker, and their outputs leave the unit without entering either.
# The gate cannot take an open-order WRITE or report a rewalk in the first cycle after a reset,
# because the WRITE grant needs the ingress flop ingress_all_slot_idle_q and otable_kill_rewalk_l5
# is a flop of the open-order table, both reset to 0 by the same reset. The wrapper holds the two
# inputs low in that cycle and leaves them free in every other.

[gold]
read_slang -D ERD_SIZE_SMALL gold/rtl/erd_pkg.sv gold/rtl/erd_sync.sv gold/rtl/erd_phase_ring.sv gold/rtl/erd_fifo.sv gold/rtl/erd_kill_walker.sv gold/rtl/erd_rate_kill.sv --top erd_rate_kill_seen <<EOT
module erd_token_buckets
  import erd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  lane_t                                 ingress_all_order_w2,
    input  lane_t                                 ingress_all_order_w3,
    input  lane_t                                 ingress_all_order_w4,
    input  lane_t                                 ingress_all_order_w5,
    input  session_config_t [SESSIONS-1:0]        regs_all_session_q,
    input  account_row_t                          tables_all_order_account_w2,
    input  logic  [SESSION_FIELD_WIDTH-1:0]       ingress_kill_session_q,
    input  logic            [TOD_WIDTH-1:0]       expo_kill_bucket_time_w3,
    output logic            [TOKEN_WIDTH:0]       kill_expo_refill_l1,
    input  logic                                  eval_kill_accept_l4,
    output logic                                  kill_eval_session_rate_l3
);
  assign kill_expo_refill_l1 = '0;
  assign kill_eval_session_rate_l3 = 1'b0;
endmodule

module erd_rate_kill_seen
  import erd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  kill_pin,
    input  lane_t                                 ingress_all_order_w2,
    input  lane_t                                 ingress_all_order_w3,
    input  lane_t                                 ingress_all_order_w4,
    input  lane_t                                 ingress_all_order_w5,
    input  session_config_t [SESSIONS-1:0]        regs_all_session_q,
    input  account_row_t                          tables_all_order_account_w2,
    input  logic            [TOD_WIDTH-1:0]       expo_kill_bucket_time_w3,
    output logic            [TOKEN_WIDTH:0]       kill_expo_refill_l1,
    input  logic  [SESSION_FIELD_WIDTH-1:0]       ingress_kill_session_q,
    input  logic                                  regs_kill_write_valid,
    input  kill_e                                 regs_kill_write_level,
    input  logic  [ACCOUNT_FIELD_WIDTH-1:0]       regs_kill_write_index,
    input  logic                                  regs_kill_write_value,
    input  logic  [           SESSIONS-1:0]       regs_kill_write_mask,
    output logic                                  kill_all_global_q,
    output logic  [           SESSIONS-1:0]       kill_all_session_q,
    output logic  [           ACCOUNTS-1:0]       kill_all_account_q,
    output logic                                  kill_regs_walking_q,
    input  logic                                  eval_kill_accept_l4,
    output logic                                  kill_eval_session_rate_l3,
    output logic                                  kill_ingress_visit_valid_q,
    output visit_t                                kill_ingress_visit_q,
    input  logic                                  s_report_tvalid,
    input  logic                                  ingress_all_slot_idle_q,
    input  logic                                  regs_ingress_open_q,
    input  logic                                  regs_ingress_access_valid,
    input  access_t                               regs_ingress_access,
    output logic                                  kill_otable_visit_generation_q,
    input  logic                                  otable_kill_visit_valid_l5,
    input  logic                                  otable_kill_visit_mark_l5,
    input  order_entry_t                          otable_kill_visit_entry_l5,
    input  logic         [VISIT_LEFT_WIDTH-1:0]   otable_kill_visit_left_l5,
    input  logic                                  otable_kill_rewalk_l5,
    output logic                                  kill_ingress_cancel_valid,
    output order_beat0_t                          kill_ingress_cancel_record,
    input  logic                                  ingress_kill_cancel_ready
);
  logic started_q;
  logic reset_n;
  logic released_q;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  erd_rate_kill u_rate_kill (
      .clk                           (clk),
      .rst_n                         (reset_n),
      .kill_pin                      (kill_pin),
      .ingress_all_order_w2          (ingress_all_order_w2),
      .ingress_all_order_w3          (ingress_all_order_w3),
      .ingress_all_order_w4          (ingress_all_order_w4),
      .ingress_all_order_w5          (ingress_all_order_w5),
      .regs_all_session_q            (regs_all_session_q),
      .tables_all_order_account_w2   (tables_all_order_account_w2),
      .expo_kill_bucket_time_w3      (expo_kill_bucket_time_w3),
      .kill_expo_refill_l1           (kill_expo_refill_l1),
      .ingress_kill_session_q        (ingress_kill_session_q),
      .regs_kill_write_valid         (regs_kill_write_valid),
      .regs_kill_write_level         (regs_kill_write_level),
      .regs_kill_write_index         (regs_kill_write_index),
      .regs_kill_write_value         (regs_kill_write_value),
      .regs_kill_write_mask          (regs_kill_write_mask),
      .kill_all_global_q             (kill_all_global_q),
      .kill_all_session_q            (kill_all_session_q),
      .kill_all_account_q            (kill_all_account_q),
      .kill_regs_walking_q           (kill_regs_walking_q),
      .eval_kill_accept_l4           (eval_kill_accept_l4),
      .kill_eval_session_rate_l3     (kill_eval_session_rate_l3),
      .kill_ingress_visit_valid_q    (kill_ingress_visit_valid_q),
      .kill_ingress_visit_q          (kill_ingress_visit_q),
      .s_report_tvalid               (s_report_tvalid),
      .ingress_all_slot_idle_q       (ingress_all_slot_idle_q && released_q),
      .regs_ingress_open_q           (regs_ingress_open_q),
      .regs_ingress_access_valid     (regs_ingress_access_valid),
      .regs_ingress_access           (regs_ingress_access),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5 && released_q),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready)
  );
endmodule
EOT
prep -top erd_rate_kill_seen
flatten
setundef -init -zero

[gate]
read_slang -D ERD_SIZE_SMALL gate/rtl/erd_pkg.sv gate/rtl/erd_sync.sv gate/rtl/erd_phase_ring.sv gate/rtl/erd_fifo.sv gate/rtl/erd_kill_walker.sv gate/rtl/erd_rate_kill.sv --top erd_rate_kill_seen <<EOT
module erd_token_buckets
  import erd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  lane_t                                 ingress_all_order_w2,
    input  lane_t                                 ingress_all_order_w3,
    input  lane_t                                 ingress_all_order_w4,
    input  lane_t                                 ingress_all_order_w5,
    input  session_config_t [SESSIONS-1:0]        regs_all_session_q,
    input  account_row_t                          tables_all_order_account_w2,
    input  logic  [SESSION_FIELD_WIDTH-1:0]       ingress_kill_session_q,
    input  logic            [TOD_WIDTH-1:0]       expo_kill_bucket_time_w3,
    output logic            [TOKEN_WIDTH:0]       kill_expo_refill_l1,
    input  logic                                  eval_kill_accept_l4,
    output logic                                  kill_eval_session_rate_l3
);
  assign kill_expo_refill_l1 = '0;
  assign kill_eval_session_rate_l3 = 1'b0;
endmodule

module erd_rate_kill_seen
  import erd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  kill_pin,
    input  lane_t                                 ingress_all_order_w2,
    input  lane_t                                 ingress_all_order_w3,
    input  lane_t                                 ingress_all_order_w4,
    input  lane_t                                 ingress_all_order_w5,
    input  session_config_t [SESSIONS-1:0]        regs_all_session_q,
    input  account_row_t                          tables_all_order_account_w2,
    input  logic            [TOD_WIDTH-1:0]       expo_kill_bucket_time_w3,
    output logic            [TOKEN_WIDTH:0]       kill_expo_refill_l1,
    input  logic  [SESSION_FIELD_WIDTH-1:0]       ingress_kill_session_q,
    input  logic                                  regs_kill_write_valid,
    input  kill_e                                 regs_kill_write_level,
    input  logic  [ACCOUNT_FIELD_WIDTH-1:0]       regs_kill_write_index,
    input  logic                                  regs_kill_write_value,
    input  logic  [           SESSIONS-1:0]       regs_kill_write_mask,
    output logic                                  kill_all_global_q,
    output logic  [           SESSIONS-1:0]       kill_all_session_q,
    output logic  [           ACCOUNTS-1:0]       kill_all_account_q,
    output logic                                  kill_regs_walking_q,
    input  logic                                  eval_kill_accept_l4,
    output logic                                  kill_eval_session_rate_l3,
    output logic                                  kill_ingress_visit_valid_q,
    output visit_t                                kill_ingress_visit_q,
    input  logic                                  s_report_tvalid,
    input  logic                                  ingress_all_slot_idle_q,
    input  logic                                  regs_ingress_open_q,
    input  logic                                  regs_ingress_access_valid,
    input  access_t                               regs_ingress_access,
    output logic                                  kill_otable_visit_generation_q,
    input  logic                                  otable_kill_visit_valid_l5,
    input  logic                                  otable_kill_visit_mark_l5,
    input  order_entry_t                          otable_kill_visit_entry_l5,
    input  logic         [VISIT_LEFT_WIDTH-1:0]   otable_kill_visit_left_l5,
    input  logic                                  otable_kill_rewalk_l5,
    output logic                                  kill_ingress_cancel_valid,
    output order_beat0_t                          kill_ingress_cancel_record,
    input  logic                                  ingress_kill_cancel_ready
);
  logic started_q;
  logic reset_n;
  logic released_q;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  erd_rate_kill u_rate_kill (
      .clk                           (clk),
      .rst_n                         (reset_n),
      .kill_pin                      (kill_pin),
      .ingress_all_order_w2          (ingress_all_order_w2),
      .ingress_all_order_w3          (ingress_all_order_w3),
      .ingress_all_order_w4          (ingress_all_order_w4),
      .ingress_all_order_w5          (ingress_all_order_w5),
      .regs_all_session_q            (regs_all_session_q),
      .tables_all_order_account_w2   (tables_all_order_account_w2),
      .expo_kill_bucket_time_w3      (expo_kill_bucket_time_w3),
      .kill_expo_refill_l1           (kill_expo_refill_l1),
      .ingress_kill_session_q        (ingress_kill_session_q),
      .regs_kill_write_valid         (regs_kill_write_valid),
      .regs_kill_write_level         (regs_kill_write_level),
      .regs_kill_write_index         (regs_kill_write_index),
      .regs_kill_write_value         (regs_kill_write_value),
      .regs_kill_write_mask          (regs_kill_write_mask),
      .kill_all_global_q             (kill_all_global_q),
      .kill_all_session_q            (kill_all_session_q),
      .kill_all_account_q            (kill_all_account_q),
      .kill_regs_walking_q           (kill_regs_walking_q),
      .eval_kill_accept_l4           (eval_kill_accept_l4),
      .kill_eval_session_rate_l3     (kill_eval_session_rate_l3),
      .kill_ingress_visit_valid_q    (kill_ingress_visit_valid_q),
      .kill_ingress_visit_q          (kill_ingress_visit_q),
      .s_report_tvalid               (s_report_tvalid),
      .ingress_all_slot_idle_q       (ingress_all_slot_idle_q && released_q),
      .regs_ingress_open_q           (regs_ingress_open_q),
      .regs_ingress_access_valid     (regs_ingress_access_valid),
      .regs_ingress_access           (regs_ingress_access),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5 && released_q),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready)
  );
endmodule
EOT
prep -top erd_rate_kill_seen
flatten
setundef -init -zero

[options]
insbuf off

# Only ports are matched, so the fault is proved in one partition with the walker.
[match erd_rate_kill_seen]
nodefault
gold-match clk
gold-match rst_n
gold-match s_report_*
gold-match kill_*
gold-match ingress_*
gold-match otable_*
gold-match regs_*
gold-match tables_*
gold-match expo_*
gold-match eval_*

[partition erd_rate_kill_seen]
merge *

[strategy pdr]
use sby
xprop off
engine abc &get; &scorr -F 4; &put; dc2; orpos; pdr
