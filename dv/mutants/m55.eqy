# Every register starts at zero on both sides, reset is held low in the first cycle and rst_n is
# free after that, as in m34.eqy. The formal build (two accounts) keeps the register block small.
# The register block drives the kill writes as it does in the gate, so the proof covers its own
# range check of KILL_ACCOUNT_INDEX. The token buckets are a stub on both sides, as in m54.eqy.
# The walker is cut at its ports: its inputs are compared, and its outputs enter both sides as the
# same free values.
# The slot flop of ingress is a free input to both units, as the gate connects them, so the access
# grant of the register block and the grants of the walker are decided from it on both sides.

[gold]
read_slang -D ERD_SIZE_FORMAL gold/rtl/erd_pkg.sv gold/rtl/erd_phase_ring.sv gold/rtl/erd_axil_slave.sv gold/rtl/erd_regs.sv gold/rtl/erd_sync.sv gold/rtl/erd_rate_kill.sv --top erd_kill_writes_seen <<EOT
(* blackbox *)
module erd_kill_walker
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill_walker_rise,
    input logic kill_walker_any_q,
    output logic kill_ingress_visit_valid_q,
    output visit_t kill_ingress_visit_q,
    input logic kill_walker_visit_taken,
    input logic kill_walker_write_taken,
    output logic kill_otable_visit_generation_q,
    input logic otable_kill_visit_valid_l5,
    input logic otable_kill_visit_mark_l5,
    input order_entry_t otable_kill_visit_entry_l5,
    input logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input logic otable_kill_rewalk_l5,
    output logic kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input logic ingress_kill_cancel_ready,
    output logic kill_regs_walking_q
);
endmodule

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

module erd_kill_writes_seen
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [REG_ADDR_WIDTH-1:0] s_axil_araddr,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [ 31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic regs_all_init_active_q,
    output logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    output logic regs_all_enable_q,
    output logic [ EPOCH_WIDTH-1:0] regs_all_epoch_q,
    output session_config_t [ SESSIONS-1:0] regs_all_session_q,
    output global_config_t regs_all_global_q,
    output logic regs_ingress_open_q,
    output logic regs_ingress_access_valid,
    output access_t regs_ingress_access,
    input logic ingress_all_slot_idle_q,
    output logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,
    input logic otable_regs_read_valid_a1,
    input logic [ ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_a1,
    input logic expo_regs_read_valid_a1,
    input logic [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_a1,
    output logic [ 7:0] regs_audit_counter_index,
    input logic [31:0] audit_regs_counter_value,
    output table_request_t regs_tables_request,
    output logic regs_tables_open_bank_q,
    input table_reply_t tables_regs_reply_q,
    input price_response_t price_regs_response,
    input logic kill_pin,
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w3,
    input lane_t ingress_all_order_w4,
    input lane_t ingress_all_order_w5,
    input account_row_t tables_all_order_account_w2,
    input logic [TOD_WIDTH-1:0] expo_kill_bucket_time_w3,
    output logic [TOKEN_WIDTH:0] kill_expo_refill_l1,
    input logic [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    output logic kill_all_global_q,
    output logic [ SESSIONS-1:0] kill_all_session_q,
    output logic [ ACCOUNTS-1:0] kill_all_account_q,
    output logic kill_regs_walking_q,
    input logic eval_kill_accept_l4,
    output logic kill_eval_session_rate_l3,
    output logic kill_ingress_visit_valid_q,
    output visit_t kill_ingress_visit_q,
    input logic s_report_tvalid,
    output logic kill_otable_visit_generation_q,
    input logic otable_kill_visit_valid_l5,
    input logic otable_kill_visit_mark_l5,
    input order_entry_t otable_kill_visit_entry_l5,
    input logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input logic otable_kill_rewalk_l5,
    output logic kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input logic ingress_kill_cancel_ready
);
  logic started_q;
  logic reset_n;
  logic regs_kill_write_valid;
  kill_e regs_kill_write_level;
  logic [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index;
  logic regs_kill_write_value;
  logic [ SESSIONS-1:0] regs_kill_write_mask;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  erd_regs u_regs (
      .clk                           (clk),
      .rst_n                         (reset_n),
      .s_axil_awvalid                (s_axil_awvalid),
      .s_axil_awready                (s_axil_awready),
      .s_axil_awaddr                 (s_axil_awaddr),
      .s_axil_wvalid                 (s_axil_wvalid),
      .s_axil_wready                 (s_axil_wready),
      .s_axil_wdata                  (s_axil_wdata),
      .s_axil_wstrb                  (s_axil_wstrb),
      .s_axil_bvalid                 (s_axil_bvalid),
      .s_axil_bready                 (s_axil_bready),
      .s_axil_bresp                  (s_axil_bresp),
      .s_axil_arvalid                (s_axil_arvalid),
      .s_axil_arready                (s_axil_arready),
      .s_axil_araddr                 (s_axil_araddr),
      .s_axil_rvalid                 (s_axil_rvalid),
      .s_axil_rready                 (s_axil_rready),
      .s_axil_rdata                  (s_axil_rdata),
      .s_axil_rresp                  (s_axil_rresp),
      .regs_all_init_active_q        (regs_all_init_active_q),
      .regs_all_init_row_q           (regs_all_init_row_q),
      .regs_all_enable_q             (regs_all_enable_q),
      .regs_all_epoch_q              (regs_all_epoch_q),
      .regs_all_session_q            (regs_all_session_q),
      .regs_all_global_q             (regs_all_global_q),
      .regs_ingress_open_q           (regs_ingress_open_q),
      .regs_ingress_access_valid     (regs_ingress_access_valid),
      .regs_ingress_access           (regs_ingress_access),
      .s_report_tvalid               (s_report_tvalid),
      .ingress_all_slot_idle_q       (ingress_all_slot_idle_q),
      .regs_state_write_row_q        (regs_state_write_row_q),
      .otable_regs_read_valid_a1     (otable_regs_read_valid_a1),
      .otable_regs_read_row_a1       (otable_regs_read_row_a1),
      .expo_regs_read_valid_a1       (expo_regs_read_valid_a1),
      .expo_regs_read_row_a1         (expo_regs_read_row_a1),
      .regs_kill_write_valid         (regs_kill_write_valid),
      .regs_kill_write_level         (regs_kill_write_level),
      .regs_kill_write_index         (regs_kill_write_index),
      .regs_kill_write_value         (regs_kill_write_value),
      .regs_kill_write_mask          (regs_kill_write_mask),
      .kill_all_global_q             (kill_all_global_q),
      .kill_all_session_q            (kill_all_session_q),
      .kill_all_account_q            (kill_all_account_q),
      .kill_regs_walking_q           (kill_regs_walking_q),
      .regs_audit_counter_index      (regs_audit_counter_index),
      .audit_regs_counter_value      (audit_regs_counter_value),
      .regs_tables_request           (regs_tables_request),
      .regs_tables_open_bank_q       (regs_tables_open_bank_q),
      .tables_regs_reply_q           (tables_regs_reply_q),
      .price_regs_response           (price_regs_response)
  );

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
      .ingress_all_slot_idle_q       (ingress_all_slot_idle_q),
      .regs_ingress_open_q           (regs_ingress_open_q),
      .regs_ingress_access_valid     (regs_ingress_access_valid),
      .regs_ingress_access           (regs_ingress_access),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready)
  );
endmodule
EOT
prep -top erd_kill_writes_seen
flatten
setundef -init -zero
expose -evert t:erd_kill_walker
delete =erd_kill_walker
cd erd_kill_writes_seen
rename u_rate_kill.u_kill_walker.kill_ingress_visit_valid_q walker_kill_ingress_visit_valid_q
rename u_rate_kill.u_kill_walker.kill_ingress_visit_q walker_kill_ingress_visit_q
rename u_rate_kill.u_kill_walker.kill_otable_visit_generation_q walker_kill_otable_visit_generation_q
rename u_rate_kill.u_kill_walker.kill_ingress_cancel_valid walker_kill_ingress_cancel_valid
rename u_rate_kill.u_kill_walker.kill_ingress_cancel_record walker_kill_ingress_cancel_record
rename u_rate_kill.u_kill_walker.kill_regs_walking_q walker_kill_regs_walking_q
cd ..

[gate]
read_slang -D ERD_SIZE_FORMAL gate/rtl/erd_pkg.sv gate/rtl/erd_phase_ring.sv gate/rtl/erd_axil_slave.sv gate/rtl/erd_regs.sv gate/rtl/erd_sync.sv gate/rtl/erd_rate_kill.sv --top erd_kill_writes_seen <<EOT
(* blackbox *)
module erd_kill_walker
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill_walker_rise,
    input logic kill_walker_any_q,
    output logic kill_ingress_visit_valid_q,
    output visit_t kill_ingress_visit_q,
    input logic kill_walker_visit_taken,
    input logic kill_walker_write_taken,
    output logic kill_otable_visit_generation_q,
    input logic otable_kill_visit_valid_l5,
    input logic otable_kill_visit_mark_l5,
    input order_entry_t otable_kill_visit_entry_l5,
    input logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input logic otable_kill_rewalk_l5,
    output logic kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input logic ingress_kill_cancel_ready,
    output logic kill_regs_walking_q
);
endmodule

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

module erd_kill_writes_seen
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [REG_ADDR_WIDTH-1:0] s_axil_araddr,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [ 31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic regs_all_init_active_q,
    output logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    output logic regs_all_enable_q,
    output logic [ EPOCH_WIDTH-1:0] regs_all_epoch_q,
    output session_config_t [ SESSIONS-1:0] regs_all_session_q,
    output global_config_t regs_all_global_q,
    output logic regs_ingress_open_q,
    output logic regs_ingress_access_valid,
    output access_t regs_ingress_access,
    input logic ingress_all_slot_idle_q,
    output logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,
    input logic otable_regs_read_valid_a1,
    input logic [ ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_a1,
    input logic expo_regs_read_valid_a1,
    input logic [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_a1,
    output logic [ 7:0] regs_audit_counter_index,
    input logic [31:0] audit_regs_counter_value,
    output table_request_t regs_tables_request,
    output logic regs_tables_open_bank_q,
    input table_reply_t tables_regs_reply_q,
    input price_response_t price_regs_response,
    input logic kill_pin,
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w3,
    input lane_t ingress_all_order_w4,
    input lane_t ingress_all_order_w5,
    input account_row_t tables_all_order_account_w2,
    input logic [TOD_WIDTH-1:0] expo_kill_bucket_time_w3,
    output logic [TOKEN_WIDTH:0] kill_expo_refill_l1,
    input logic [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    output logic kill_all_global_q,
    output logic [ SESSIONS-1:0] kill_all_session_q,
    output logic [ ACCOUNTS-1:0] kill_all_account_q,
    output logic kill_regs_walking_q,
    input logic eval_kill_accept_l4,
    output logic kill_eval_session_rate_l3,
    output logic kill_ingress_visit_valid_q,
    output visit_t kill_ingress_visit_q,
    input logic s_report_tvalid,
    output logic kill_otable_visit_generation_q,
    input logic otable_kill_visit_valid_l5,
    input logic otable_kill_visit_mark_l5,
    input order_entry_t otable_kill_visit_entry_l5,
    input logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input logic otable_kill_rewalk_l5,
    output logic kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input logic ingress_kill_cancel_ready
);
  logic started_q;
  logic reset_n;
  logic regs_kill_write_valid;
  kill_e regs_kill_write_level;
  logic [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index;
  logic regs_kill_write_value;
  logic [ SESSIONS-1:0] regs_kill_write_mask;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  erd_regs u_regs (
      .clk                           (clk),
      .rst_n                         (reset_n),
      .s_axil_awvalid                (s_axil_awvalid),
      .s_axil_awready                (s_axil_awready),
      .s_axil_awaddr                 (s_axil_awaddr),
      .s_axil_wvalid                 (s_axil_wvalid),
      .s_axil_wready                 (s_axil_wready),
      .s_axil_wdata                  (s_axil_wdata),
      .s_axil_wstrb                  (s_axil_wstrb),
      .s_axil_bvalid                 (s_axil_bvalid),
      .s_axil_bready                 (s_axil_bready),
      .s_axil_bresp                  (s_axil_bresp),
      .s_axil_arvalid                (s_axil_arvalid),
      .s_axil_arready                (s_axil_arready),
      .s_axil_araddr                 (s_axil_araddr),
      .s_axil_rvalid                 (s_axil_rvalid),
      .s_axil_rready                 (s_axil_rready),
      .s_axil_rdata                  (s_axil_rdata),
      .s_axil_rresp                  (s_axil_rresp),
      .regs_all_init_active_q        (regs_all_init_active_q),
      .regs_all_init_row_q           (regs_all_init_row_q),
      .regs_all_enable_q             (regs_all_enable_q),
      .regs_all_epoch_q              (regs_all_epoch_q),
      .regs_all_session_q            (regs_all_session_q),
      .regs_all_global_q             (regs_all_global_q),
      .regs_ingress_open_q           (regs_ingress_open_q),
      .regs_ingress_access_valid     (regs_ingress_access_valid),
      .regs_ingress_access           (regs_ingress_access),
      .s_report_tvalid               (s_report_tvalid),
      .ingress_all_slot_idle_q       (ingress_all_slot_idle_q),
      .regs_state_write_row_q        (regs_state_write_row_q),
      .otable_regs_read_valid_a1     (otable_regs_read_valid_a1),
      .otable_regs_read_row_a1       (otable_regs_read_row_a1),
      .expo_regs_read_valid_a1       (expo_regs_read_valid_a1),
      .expo_regs_read_row_a1         (expo_regs_read_row_a1),
      .regs_kill_write_valid         (regs_kill_write_valid),
      .regs_kill_write_level         (regs_kill_write_level),
      .regs_kill_write_index         (regs_kill_write_index),
      .regs_kill_write_value         (regs_kill_write_value),
      .regs_kill_write_mask          (regs_kill_write_mask),
      .kill_all_global_q             (kill_all_global_q),
      .kill_all_session_q            (kill_all_session_q),
      .kill_all_account_q            (kill_all_account_q),
      .kill_regs_walking_q           (kill_regs_walking_q),
      .regs_audit_counter_index      (regs_audit_counter_index),
      .audit_regs_counter_value      (audit_regs_counter_value),
      .regs_tables_request           (regs_tables_request),
      .regs_tables_open_bank_q       (regs_tables_open_bank_q),
      .tables_regs_reply_q           (tables_regs_reply_q),
      .price_regs_response           (price_regs_response)
  );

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
      .ingress_all_slot_idle_q       (ingress_all_slot_idle_q),
      .regs_ingress_open_q           (regs_ingress_open_q),
      .regs_ingress_access_valid     (regs_ingress_access_valid),
      .regs_ingress_access           (regs_ingress_access),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready)
  );
endmodule
EOT
prep -top erd_kill_writes_seen
flatten
setundef -init -zero
expose -evert t:erd_kill_walker
delete =erd_kill_walker
cd erd_kill_writes_seen
rename u_rate_kill.u_kill_walker.kill_ingress_visit_valid_q walker_kill_ingress_visit_valid_q
rename u_rate_kill.u_kill_walker.kill_ingress_visit_q walker_kill_ingress_visit_q
rename u_rate_kill.u_kill_walker.kill_otable_visit_generation_q walker_kill_otable_visit_generation_q
rename u_rate_kill.u_kill_walker.kill_ingress_cancel_valid walker_kill_ingress_cancel_valid
rename u_rate_kill.u_kill_walker.kill_ingress_cancel_record walker_kill_ingress_cancel_record
rename u_rate_kill.u_kill_walker.kill_regs_walking_q walker_kill_regs_walking_q
cd ..

[options]
insbuf off

# Only ports are matched, so the kill writes are proved in one partition with the register block.
[match erd_kill_writes_seen]
nodefault
gold-match clk
gold-match rst_n
gold-match s_axil_*
gold-match s_report_*
gold-match regs_*
gold-match kill_*
gold-match ingress_*
gold-match otable_*
gold-match expo_*
gold-match audit_*
gold-match tables_*
gold-match price_*
gold-match eval_*
gold-match walker_*
gold-match u_rate_kill.u_kill_walker.*

[partition erd_kill_writes_seen]
merge *

[strategy pdr]
use sby
xprop off
engine abc &get; &scorr -F 4; &put; dc2; orpos; pdr
