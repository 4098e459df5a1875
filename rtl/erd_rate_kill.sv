// Kill bits and their sampling, token buckets and the cancel-all walker.
module erd_rate_kill
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill_pin,

    // BUCKET INPUTS
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w3,
    input lane_t ingress_all_order_w4,
    input lane_t ingress_all_order_w5,
    input session_config_t [SESSIONS-1:0] regs_all_session_q,
    input account_row_t tables_all_order_account_w2,
    input logic [TOD_WIDTH-1:0] expo_kill_bucket_time_w3,
    output logic [TOKEN_WIDTH:0] kill_expo_refill_l1,

    // KILL SAMPLING
    input logic [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,

    // KILL BITS
    input  logic                            regs_kill_write_valid,
    input  kill_e                           regs_kill_write_level,
    input  logic  [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index,
    input  logic                            regs_kill_write_value,
    input  logic  [           SESSIONS-1:0] regs_kill_write_mask,
    output logic                            kill_all_global_q,
    output logic  [           SESSIONS-1:0] kill_all_session_q,
    output logic  [           ACCOUNTS-1:0] kill_all_account_q,
    output logic                            kill_regs_walking_q,

    // SESSION BUCKET IN THE LOOP
    input  logic eval_kill_accept_l4,
    output logic kill_eval_session_rate_l3,

    // REPORT SLOT
    input logic    s_report_tvalid,
    input logic    ingress_all_slot_idle_q,
    input logic    regs_ingress_open_q,
    input logic    regs_ingress_access_valid,
    // Only the command and the table of an access are read.
    // verilator lint_off UNUSEDSIGNAL
    input access_t regs_ingress_access,
    // verilator lint_on UNUSEDSIGNAL

    // WALKER
    output logic                                kill_ingress_visit_valid_q,
    output visit_t                              kill_ingress_visit_q,
    output logic                                kill_otable_visit_generation_q,
    input  logic                                otable_kill_visit_valid_l5,
    input  logic                                otable_kill_visit_mark_l5,
    input  order_entry_t                        otable_kill_visit_entry_l5,
    input  logic         [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input  logic                                otable_kill_rewalk_l5,

    // GATE CANCELS
    output logic         kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input  logic         ingress_kill_cancel_ready
);

  // KILL PIN
  logic kill_pin_sync;

  erd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_kill_pin_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(kill_pin),
      .sync_out(kill_pin_sync)
  );

  // KILL WRITES
  logic write_global;
  logic write_session;
  logic write_account;
  logic [ACCOUNT_INDEX_WIDTH-1:0] write_account_index;
  logic global_en;
  logic global_d;

  assign write_account_index = regs_kill_write_index[ACCOUNT_INDEX_WIDTH-1:0];
  assign write_global = regs_kill_write_valid && regs_kill_write_level == KILL_GLOBAL;
  assign write_session = regs_kill_write_valid && regs_kill_write_level == KILL_SESSION;
  assign write_account = regs_kill_write_valid && regs_kill_write_level == KILL_ACCOUNT
      && regs_kill_write_index < ACCOUNT_FIELD_WIDTH'(ACCOUNTS);

  // The synchronized pin wins over a clearing write in the same cycle.
  assign global_en = write_global || kill_pin_sync;
  assign global_d = kill_pin_sync || regs_kill_write_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_all_global_q <= 1'b0;
    else if (global_en) kill_all_global_q <= global_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_all_session_q <= '0;
    else if (write_session) kill_all_session_q <= regs_kill_write_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_all_account_q <= '0;
    end else begin
      for (int account = 0; account < ACCOUNTS; account++) begin
        if (write_account && write_account_index == ACCOUNT_INDEX_WIDTH'(account)) begin
          kill_all_account_q[account] <= regs_kill_write_value;
        end
      end
    end
  end

  // NEW KILLS
  logic kill_walker_rise;
  logic kill_walker_any_q;
  logic kill_any;

  assign kill_walker_rise = (global_en && global_d && !kill_all_global_q)
      || (write_session && (regs_kill_write_mask & ~kill_all_session_q) != '0)
      || (write_account && regs_kill_write_value && !kill_all_account_q[write_account_index]);

  assign kill_any = kill_all_global_q || kill_all_session_q != '0 || kill_all_account_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_walker_any_q <= 1'b0;
    else kill_walker_any_q <= kill_any;
  end

  // REPORT SLOT
  // Repeat the grants of erd_ingress, so that no grant reaches the walker through ingress logic.
  logic slot_free;
  logic kill_walker_visit_taken;
  logic kill_walker_write_taken;

  assign slot_free =
      report_slot_available(ingress_all_slot_idle_q, regs_ingress_open_q, s_report_tvalid);
  assign kill_walker_visit_taken = slot_free && kill_ingress_visit_valid_q
      && !regs_ingress_access_valid;
  assign kill_walker_write_taken = slot_free && regs_ingress_access_valid
      && regs_ingress_access.write && regs_ingress_access.table_id == TABLE_OPEN_ORDER;

  // TOKEN BUCKETS
  erd_token_buckets u_token_buckets (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingress_all_order_w2       (ingress_all_order_w2),
      .ingress_all_order_w3       (ingress_all_order_w3),
      .ingress_all_order_w4       (ingress_all_order_w4),
      .ingress_all_order_w5       (ingress_all_order_w5),
      .regs_all_session_q         (regs_all_session_q),
      .tables_all_order_account_w2(tables_all_order_account_w2),
      .ingress_kill_session_q     (ingress_kill_session_q),
      .expo_kill_bucket_time_w3   (expo_kill_bucket_time_w3),
      .kill_expo_refill_l1        (kill_expo_refill_l1),
      .eval_kill_accept_l4        (eval_kill_accept_l4),
      .kill_eval_session_rate_l3  (kill_eval_session_rate_l3)
  );

  // WALKER
  erd_kill_walker u_kill_walker (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .kill_walker_rise          (kill_walker_rise),
      .kill_walker_any_q         (kill_walker_any_q),
      .kill_ingress_visit_valid_q(kill_ingress_visit_valid_q),
      .kill_ingress_visit_q      (kill_ingress_visit_q),
      .kill_walker_visit_taken   (kill_walker_visit_taken),
      .kill_walker_write_taken   (kill_walker_write_taken),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5(otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5 (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5(otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5 (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5     (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record(kill_ingress_cancel_record),
      .ingress_kill_cancel_ready (ingress_kill_cancel_ready),
      .kill_regs_walking_q       (kill_regs_walking_q)
  );

endmodule
