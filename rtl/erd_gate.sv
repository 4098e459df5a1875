// Top level of the Erdre-PTR pre-trade risk gate.
module erd_gate
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TOD_WIDTH-1:0] tod_ns,
    input logic kill_pin,

    // ORDER STREAM
    input  logic                  s_order_tvalid,
    output logic                  s_order_tready,
    input  logic [BEAT_WIDTH-1:0] s_order_tdata,
    input  logic                  s_order_tlast,

    // REPORT STREAM
    input  logic                  s_report_tvalid,
    output logic                  s_report_tready,
    input  logic [BEAT_WIDTH-1:0] s_report_tdata,
    input  logic                  s_report_tlast,

    // REFERENCE PRICE STREAM
    input  logic                      s_ref_tvalid,
    output logic                      s_ref_tready,
    input  logic [REF_BEAT_WIDTH-1:0] s_ref_tdata,

    // EGRESS
    output logic                         m_egress_tvalid,
    input  logic                         m_egress_tready,
    output logic [       BEAT_WIDTH-1:0] m_egress_tdata,
    output logic                         m_egress_tlast,
    output logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,

    // VERDICT
    output logic                           verdict_valid,
    output logic                           verdict_accept,
    output logic [       REASON_WIDTH-1:0] verdict_reason,
    output logic [SESSION_FIELD_WIDTH-1:0] verdict_session,
    output logic [         COID_WIDTH-1:0] verdict_client_order_id,
    output logic [     SEQUENCE_WIDTH-1:0] verdict_sequence,

    // AUDIT
    output logic                  m_audit_tvalid,
    input  logic                  m_audit_tready,
    output logic [BEAT_WIDTH-1:0] m_audit_tdata,
    output logic                  m_audit_tlast,

    // AXI4-LITE
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [              31:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [REG_ADDR_WIDTH-1:0] s_axil_araddr,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [              31:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp
);

  // RESET
  logic gate_rst_n;

  // SCHEDULE AND LANES
  logic [CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q;
  lane_t ingress_all_order_w1;
  lane_t ingress_all_order_w2;
  lane_t ingress_all_order_w3;
  lane_t ingress_all_order_w4;
  lane_t ingress_all_order_w5;
  lane_t ingress_all_report_w1;
  lane_t ingress_all_report_w2;
  lane_t ingress_all_report_w3;
  lane_t ingress_all_report_w4;

  // CONTROL
  logic regs_all_init_active_q;
  logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q;
  logic regs_all_enable_q;
  logic [EPOCH_WIDTH-1:0] regs_all_epoch_q;
  session_config_t [SESSIONS-1:0] regs_all_session_q;
  global_config_t regs_all_global_q;
  logic regs_ingress_open_q;

  // KILL
  logic kill_all_global_q;
  logic [SESSIONS-1:0] kill_all_session_q;
  logic [ACCOUNTS-1:0] kill_all_account_q;
  logic [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q;
  logic regs_kill_write_valid;
  kill_e regs_kill_write_level;
  logic [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index;
  logic regs_kill_write_value;
  logic [SESSIONS-1:0] regs_kill_write_mask;
  logic kill_regs_walking_q;

  // REPORT-LANE FILL-INS
  logic ingress_all_slot_idle_q;
  logic kill_ingress_visit_valid_q;
  visit_t kill_ingress_visit_q;
  logic kill_otable_visit_generation_q;
  logic regs_ingress_access_valid;
  access_t regs_ingress_access;
  logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q;

  // GATE CANCELS
  logic kill_ingress_cancel_valid;
  order_beat0_t kill_ingress_cancel_record;
  logic ingress_kill_cancel_ready;

  // REFERENCE PRICE FEED
  logic ingress_price_valid_q;
  ref_beat_t ingress_price_beat_q;
  logic [TOD_WIDTH-1:0] ingress_price_tod_q;
  logic [PHASE_WIDTH-1:0] ingress_price_phase_q;

  // CONFIGURATION ROWS
  instrument_row_t tables_all_order_instrument_w2;
  account_row_t tables_all_order_account_w2;
  instrument_row_t tables_all_report_instrument_w2;
  ref_row_t price_all_order_ref_w2;

  // CLUSTER-INTERNAL
  table_request_t regs_tables_request;
  logic regs_tables_open_bank_q;
  table_reply_t tables_regs_reply_q;
  price_response_t price_regs_response;
  static_products_t mul_eval_checks_w4;

  // PRODUCTS
  order_products_t mul_all_order_products_w4;
  report_products_t mul_all_report_products_w4;

  // DECISION
  logic eval_otable_accept_l4;
  logic eval_expo_accept_l4;
  logic eval_kill_accept_l4;
  reason_e eval_audit_reason_l5;

  // LOOP FLAGS AND IMAGES
  reservation_t otable_expo_order_reservation_l2;
  reservation_t otable_expo_report_reject_l2;
  reservation_t otable_expo_report_accept_l2;
  logic otable_expo_same_entry_l2;
  release_t otable_expo_release_l2;
  order_flags_t otable_eval_flags_l3;
  exposure_flags_t expo_eval_flags_l3;
  logic kill_eval_session_rate_l3;
  logic [TOKEN_WIDTH:0] kill_expo_refill_l1;
  logic [TOD_WIDTH-1:0] expo_kill_bucket_time_w3;

  // WALKER
  logic otable_kill_visit_valid_l5;
  logic otable_kill_visit_mark_l5;
  order_entry_t otable_kill_visit_entry_l5;
  logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5;
  logic otable_kill_rewalk_l5;

  // AUDIT AND COUNTERS
  logic otable_audit_report_hit_l5;
  logic otable_audit_overfill_l5;
  audit_figures_t expo_audit_order_figures_l5;
  audit_figures_t expo_audit_report_figures_l5;
  logic [7:0] regs_audit_counter_index;
  logic [31:0] audit_regs_counter_value;

  // STATE TABLE REGISTER READS
  logic otable_regs_read_valid_l5;
  logic [ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_l5;
  logic expo_regs_read_valid_l5;
  logic [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_l5;

  erd_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (gate_rst_n)
  );

  erd_ingress u_ingress (
      .clk                       (clk),
      .rst_n                     (gate_rst_n),
      .tod_ns                    (tod_ns),
      .s_order_tvalid            (s_order_tvalid),
      .s_order_tready            (s_order_tready),
      .s_order_tdata             (s_order_tdata),
      .s_order_tlast             (s_order_tlast),
      .s_report_tvalid           (s_report_tvalid),
      .s_report_tready           (s_report_tready),
      .s_report_tdata            (s_report_tdata),
      .s_report_tlast            (s_report_tlast),
      .s_ref_tvalid              (s_ref_tvalid),
      .s_ref_tready              (s_ref_tready),
      .s_ref_tdata               (s_ref_tdata),
      .m_egress_tvalid           (m_egress_tvalid),
      .m_egress_tready           (m_egress_tready),
      .m_egress_tdata            (m_egress_tdata),
      .m_egress_tlast            (m_egress_tlast),
      .m_egress_tuser            (m_egress_tuser),
      .regs_ingress_open_q       (regs_ingress_open_q),
      .regs_all_enable_q         (regs_all_enable_q),
      .ingress_kill_session_q    (ingress_kill_session_q),
      .kill_all_global_q         (kill_all_global_q),
      .kill_all_session_q        (kill_all_session_q),
      .kill_all_account_q        (kill_all_account_q),
      .ingress_all_slot_idle_q   (ingress_all_slot_idle_q),
      .kill_ingress_visit_valid_q(kill_ingress_visit_valid_q),
      .kill_ingress_visit_q      (kill_ingress_visit_q),
      .regs_ingress_access_valid (regs_ingress_access_valid),
      .regs_ingress_access       (regs_ingress_access),
      .kill_ingress_cancel_valid (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record(kill_ingress_cancel_record),
      .ingress_kill_cancel_ready (ingress_kill_cancel_ready),
      .ingress_price_valid_q     (ingress_price_valid_q),
      .ingress_price_beat_q      (ingress_price_beat_q),
      .ingress_price_tod_q       (ingress_price_tod_q),
      .ingress_price_phase_q     (ingress_price_phase_q),
      .ingress_all_cycle_q       (ingress_all_cycle_q),
      .ingress_all_order_w1      (ingress_all_order_w1),
      .ingress_all_order_w2      (ingress_all_order_w2),
      .ingress_all_order_w3      (ingress_all_order_w3),
      .ingress_all_order_w4      (ingress_all_order_w4),
      .ingress_all_order_w5      (ingress_all_order_w5),
      .ingress_all_report_w1     (ingress_all_report_w1),
      .ingress_all_report_w2     (ingress_all_report_w2),
      .ingress_all_report_w3     (ingress_all_report_w3),
      .ingress_all_report_w4     (ingress_all_report_w4)
  );

  erd_regs u_regs (
      .clk                      (clk),
      .rst_n                    (gate_rst_n),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .regs_all_init_active_q   (regs_all_init_active_q),
      .regs_all_init_row_q      (regs_all_init_row_q),
      .regs_all_enable_q        (regs_all_enable_q),
      .regs_all_epoch_q         (regs_all_epoch_q),
      .regs_all_session_q       (regs_all_session_q),
      .regs_all_global_q        (regs_all_global_q),
      .regs_ingress_open_q      (regs_ingress_open_q),
      .regs_ingress_access_valid(regs_ingress_access_valid),
      .regs_ingress_access      (regs_ingress_access),
      .s_report_tvalid          (s_report_tvalid),
      .ingress_all_slot_idle_q  (ingress_all_slot_idle_q),
      .regs_state_write_row_q   (regs_state_write_row_q),
      .otable_regs_read_valid_a1(otable_regs_read_valid_l5),
      .otable_regs_read_row_a1  (otable_regs_read_row_l5),
      .expo_regs_read_valid_a1  (expo_regs_read_valid_l5),
      .expo_regs_read_row_a1    (expo_regs_read_row_l5),
      .regs_kill_write_valid    (regs_kill_write_valid),
      .regs_kill_write_level    (regs_kill_write_level),
      .regs_kill_write_index    (regs_kill_write_index),
      .regs_kill_write_value    (regs_kill_write_value),
      .regs_kill_write_mask     (regs_kill_write_mask),
      .kill_all_global_q        (kill_all_global_q),
      .kill_all_session_q       (kill_all_session_q),
      .kill_all_account_q       (kill_all_account_q),
      .kill_regs_walking_q      (kill_regs_walking_q),
      .regs_audit_counter_index (regs_audit_counter_index),
      .audit_regs_counter_value (audit_regs_counter_value),
      .regs_tables_request      (regs_tables_request),
      .regs_tables_open_bank_q  (regs_tables_open_bank_q),
      .tables_regs_reply_q      (tables_regs_reply_q),
      .price_regs_response      (price_regs_response)
  );

  erd_ref_tables u_ref_tables (
      .clk                            (clk),
      .rst_n                          (gate_rst_n),
      .ingress_all_order_w1           (ingress_all_order_w1),
      .ingress_all_report_w1          (ingress_all_report_w1),
      .regs_all_init_active_q         (regs_all_init_active_q),
      .regs_all_init_row_q            (regs_all_init_row_q),
      .regs_tables_request            (regs_tables_request),
      .regs_tables_open_bank_q        (regs_tables_open_bank_q),
      .tables_regs_reply_q            (tables_regs_reply_q),
      .tables_all_order_instrument_w2 (tables_all_order_instrument_w2),
      .tables_all_order_account_w2    (tables_all_order_account_w2),
      .tables_all_report_instrument_w2(tables_all_report_instrument_w2)
  );

  erd_ref_price u_ref_price (
      .clk                   (clk),
      .rst_n                 (gate_rst_n),
      .ingress_all_order_w1  (ingress_all_order_w1),
      .ingress_price_valid_q (ingress_price_valid_q),
      .ingress_price_beat_q  (ingress_price_beat_q),
      .ingress_price_tod_q   (ingress_price_tod_q),
      .ingress_price_phase_q (ingress_price_phase_q),
      .regs_all_init_active_q(regs_all_init_active_q),
      .regs_all_init_row_q   (regs_all_init_row_q),
      .regs_tables_request   (regs_tables_request),
      .price_regs_response   (price_regs_response),
      .price_all_order_ref_w2(price_all_order_ref_w2)
  );

  erd_notional_mul u_notional_mul (
      .clk                            (clk),
      .rst_n                          (gate_rst_n),
      .ingress_all_order_w2           (ingress_all_order_w2),
      .ingress_all_report_w2          (ingress_all_report_w2),
      .tables_all_order_instrument_w2 (tables_all_order_instrument_w2),
      .tables_all_report_instrument_w2(tables_all_report_instrument_w2),
      .price_all_order_ref_w2         (price_all_order_ref_w2),
      .mul_eval_checks_w4             (mul_eval_checks_w4),
      .mul_all_order_products_w4      (mul_all_order_products_w4),
      .mul_all_report_products_w4     (mul_all_report_products_w4)
  );

  erd_check_eval u_check_eval (
      .clk                           (clk),
      .rst_n                         (gate_rst_n),
      .ingress_all_cycle_q           (ingress_all_cycle_q),
      .ingress_all_order_w2          (ingress_all_order_w2),
      .ingress_all_order_w3          (ingress_all_order_w3),
      .ingress_all_order_w4          (ingress_all_order_w4),
      .ingress_all_order_w5          (ingress_all_order_w5),
      .tables_all_order_instrument_w2(tables_all_order_instrument_w2),
      .tables_all_order_account_w2   (tables_all_order_account_w2),
      .price_all_order_ref_w2        (price_all_order_ref_w2),
      .regs_all_session_q            (regs_all_session_q),
      .regs_all_global_q             (regs_all_global_q),
      .mul_eval_checks_w4            (mul_eval_checks_w4),
      .mul_all_order_products_w4     (mul_all_order_products_w4),
      .otable_eval_flags_l3          (otable_eval_flags_l3),
      .expo_eval_flags_l3            (expo_eval_flags_l3),
      .kill_eval_session_rate_l3     (kill_eval_session_rate_l3),
      .eval_otable_accept_l4         (eval_otable_accept_l4),
      .eval_expo_accept_l4           (eval_expo_accept_l4),
      .eval_kill_accept_l4           (eval_kill_accept_l4),
      .eval_audit_reason_l5          (eval_audit_reason_l5),
      .verdict_valid                 (verdict_valid),
      .verdict_accept                (verdict_accept),
      .verdict_reason                (verdict_reason),
      .verdict_session               (verdict_session),
      .verdict_client_order_id       (verdict_client_order_id),
      .verdict_sequence              (verdict_sequence)
  );

  erd_order_table u_order_table (
      .clk                             (clk),
      .rst_n                           (gate_rst_n),
      .ingress_all_order_w2            (ingress_all_order_w2),
      .ingress_all_order_w3            (ingress_all_order_w3),
      .ingress_all_order_w4            (ingress_all_order_w4),
      .ingress_all_report_w2           (ingress_all_report_w2),
      .ingress_all_report_w3           (ingress_all_report_w3),
      .ingress_all_report_w4           (ingress_all_report_w4),
      .regs_all_init_active_q          (regs_all_init_active_q),
      .regs_all_init_row_q             (regs_all_init_row_q),
      .mul_all_order_products_w4       (mul_all_order_products_w4),
      .mul_all_report_products_w4      (mul_all_report_products_w4),
      .eval_otable_accept_l4           (eval_otable_accept_l4),
      .kill_all_global_q               (kill_all_global_q),
      .kill_all_session_q              (kill_all_session_q),
      .kill_all_account_q              (kill_all_account_q),
      .kill_otable_visit_generation_q  (kill_otable_visit_generation_q),
      .regs_state_write_row_q          (regs_state_write_row_q),
      .otable_eval_flags_l3            (otable_eval_flags_l3),
      .otable_expo_order_reservation_l2(otable_expo_order_reservation_l2),
      .otable_expo_report_reject_l2    (otable_expo_report_reject_l2),
      .otable_expo_report_accept_l2    (otable_expo_report_accept_l2),
      .otable_expo_same_entry_l2       (otable_expo_same_entry_l2),
      .otable_expo_release_l2          (otable_expo_release_l2),
      .otable_kill_visit_valid_l5      (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5       (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5      (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5       (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5           (otable_kill_rewalk_l5),
      .otable_audit_report_hit_l5      (otable_audit_report_hit_l5),
      .otable_audit_overfill_l5        (otable_audit_overfill_l5),
      .otable_regs_read_valid_l5       (otable_regs_read_valid_l5),
      .otable_regs_read_row_l5         (otable_regs_read_row_l5)
  );

  erd_exposure u_exposure (
      .clk                             (clk),
      .rst_n                           (gate_rst_n),
      .ingress_all_order_w2            (ingress_all_order_w2),
      .ingress_all_order_w3            (ingress_all_order_w3),
      .ingress_all_order_w4            (ingress_all_order_w4),
      .ingress_all_report_w2           (ingress_all_report_w2),
      .ingress_all_report_w3           (ingress_all_report_w3),
      .ingress_all_report_w4           (ingress_all_report_w4),
      .regs_all_init_active_q          (regs_all_init_active_q),
      .regs_all_init_row_q             (regs_all_init_row_q),
      .tables_all_order_instrument_w2  (tables_all_order_instrument_w2),
      .tables_all_order_account_w2     (tables_all_order_account_w2),
      .mul_all_report_products_w4      (mul_all_report_products_w4),
      .otable_expo_order_reservation_l2(otable_expo_order_reservation_l2),
      .otable_expo_report_reject_l2    (otable_expo_report_reject_l2),
      .otable_expo_report_accept_l2    (otable_expo_report_accept_l2),
      .otable_expo_same_entry_l2       (otable_expo_same_entry_l2),
      .otable_expo_release_l2          (otable_expo_release_l2),
      .kill_expo_refill_l1             (kill_expo_refill_l1),
      .expo_kill_bucket_time_w3        (expo_kill_bucket_time_w3),
      .eval_expo_accept_l4             (eval_expo_accept_l4),
      .regs_state_write_row_q          (regs_state_write_row_q),
      .expo_eval_flags_l3              (expo_eval_flags_l3),
      .expo_audit_order_figures_l5     (expo_audit_order_figures_l5),
      .expo_audit_report_figures_l5    (expo_audit_report_figures_l5),
      .expo_regs_read_valid_l5         (expo_regs_read_valid_l5),
      .expo_regs_read_row_l5           (expo_regs_read_row_l5)
  );

  erd_rate_kill u_rate_kill (
      .clk                        (clk),
      .rst_n                      (gate_rst_n),
      .kill_pin                   (kill_pin),
      .ingress_all_order_w2       (ingress_all_order_w2),
      .ingress_all_order_w3       (ingress_all_order_w3),
      .ingress_all_order_w4       (ingress_all_order_w4),
      .ingress_all_order_w5       (ingress_all_order_w5),
      .regs_all_session_q         (regs_all_session_q),
      .tables_all_order_account_w2(tables_all_order_account_w2),
      .expo_kill_bucket_time_w3   (expo_kill_bucket_time_w3),
      .kill_expo_refill_l1        (kill_expo_refill_l1),
      .ingress_kill_session_q     (ingress_kill_session_q),
      .regs_kill_write_valid      (regs_kill_write_valid),
      .regs_kill_write_level      (regs_kill_write_level),
      .regs_kill_write_index      (regs_kill_write_index),
      .regs_kill_write_value      (regs_kill_write_value),
      .regs_kill_write_mask       (regs_kill_write_mask),
      .kill_all_global_q          (kill_all_global_q),
      .kill_all_session_q         (kill_all_session_q),
      .kill_all_account_q         (kill_all_account_q),
      .kill_regs_walking_q        (kill_regs_walking_q),
      .eval_kill_accept_l4        (eval_kill_accept_l4),
      .kill_eval_session_rate_l3  (kill_eval_session_rate_l3),
      .s_report_tvalid            (s_report_tvalid),
      .ingress_all_slot_idle_q    (ingress_all_slot_idle_q),
      .regs_ingress_open_q        (regs_ingress_open_q),
      .regs_ingress_access_valid  (regs_ingress_access_valid),
      .regs_ingress_access        (regs_ingress_access),
      .kill_ingress_visit_valid_q (kill_ingress_visit_valid_q),
      .kill_ingress_visit_q       (kill_ingress_visit_q),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5 (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5  (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5 (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5  (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5      (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid  (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready  (ingress_kill_cancel_ready)
  );

  erd_audit u_audit (
      .clk                         (clk),
      .rst_n                       (gate_rst_n),
      .m_audit_tvalid              (m_audit_tvalid),
      .m_audit_tready              (m_audit_tready),
      .m_audit_tdata               (m_audit_tdata),
      .m_audit_tlast               (m_audit_tlast),
      .regs_all_epoch_q            (regs_all_epoch_q),
      .ingress_all_order_w4        (ingress_all_order_w4),
      .ingress_all_order_w5        (ingress_all_order_w5),
      .ingress_all_report_w4       (ingress_all_report_w4),
      .otable_kill_visit_entry_l5  (otable_kill_visit_entry_l5),
      .eval_audit_reason_l5        (eval_audit_reason_l5),
      .otable_audit_report_hit_l5  (otable_audit_report_hit_l5),
      .otable_audit_overfill_l5    (otable_audit_overfill_l5),
      .otable_kill_visit_mark_l5   (otable_kill_visit_mark_l5),
      .expo_audit_order_figures_l5 (expo_audit_order_figures_l5),
      .expo_audit_report_figures_l5(expo_audit_report_figures_l5),
      .regs_audit_counter_index    (regs_audit_counter_index),
      .audit_regs_counter_value    (audit_regs_counter_value)
  );

endmodule
