module erd_regs_prop
  import erd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      s_axil_awvalid,
    input logic            [     REG_ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic                                      s_axil_wvalid,
    input logic            [                   31:0] s_axil_wdata,
    input logic            [                    3:0] s_axil_wstrb,
    input logic                                      s_axil_bready,
    input logic                                      s_axil_arvalid,
    input logic            [     REG_ADDR_WIDTH-1:0] s_axil_araddr,
    input logic                                      s_axil_rready,
    input logic                                      slot_idle_pick,
    input logic                                      report_valid,
    input logic                                      otable_read_valid,
    input logic            [  ORDER_ENTRY_WIDTH-1:0] otable_read_row,
    input logic                                      expo_read_valid,
    input logic            [ACCOUNT_STATE_WIDTH-1:0] expo_read_row,
    input logic                                      kill_global,
    input logic            [           SESSIONS-1:0] kill_session,
    input logic            [           ACCOUNTS-1:0] kill_account,
    input logic                                      kill_walking,
    input logic            [                   31:0] counter_value,
    input table_reply_t                              tables_reply,
    input price_response_t                           price_response
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WINDOW_INDEX_WIDTH = $clog2(ACCESS_WAIT_WINDOWS + 2);
  localparam logic [WINDOW_INDEX_WIDTH-1:0] LAST_WINDOW = WINDOW_INDEX_WIDTH'(ACCESS_WAIT_WINDOWS);
  // A taken access answers by the cycle after the fifth window end that follows the one taking it.
  localparam int unsigned TAKEN_BOUND = 5 * PHASES + 1;
  localparam int unsigned TAKEN_WIDTH = $clog2(TAKEN_BOUND + 1);

  // RESET AND PHASE
  logic checking;
  logic [PHASES-1:0] phase_q;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  (phase_q)
  );

  // UNIT
  logic                                      s_axil_awready;
  logic                                      s_axil_wready;
  logic                                      s_axil_bvalid;
  logic            [                    1:0] s_axil_bresp;
  logic                                      s_axil_arready;
  logic                                      s_axil_rvalid;
  logic            [                   31:0] s_axil_rdata;
  logic            [                    1:0] s_axil_rresp;
  logic                                      init_active;
  logic            [     INIT_ROW_WIDTH-1:0] init_row;
  logic                                      enable;
  logic            [        EPOCH_WIDTH-1:0] epoch;
  session_config_t [           SESSIONS-1:0] session_config;
  global_config_t                            global_config;
  logic                                      ingress_open;
  logic                                      access_valid;
  access_t                                   access;
  logic                                      slot_idle;
  logic                                      access_taken;
  logic            [TABLE_DATA_WORDS*32-1:0] write_row;
  logic                                      kill_write_valid;
  kill_e                                     kill_write_level;
  logic            [ACCOUNT_FIELD_WIDTH-1:0] kill_write_index;
  logic                                      kill_write_value;
  logic            [           SESSIONS-1:0] kill_write_mask;
  logic            [                    7:0] counter_index;
  table_request_t                            tables_request;
  logic                                      open_bank;

  erd_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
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
      .regs_all_init_active_q   (init_active),
      .regs_all_init_row_q      (init_row),
      .regs_all_enable_q        (enable),
      .regs_all_epoch_q         (epoch),
      .regs_all_session_q       (session_config),
      .regs_all_global_q        (global_config),
      .regs_ingress_open_q      (ingress_open),
      .regs_ingress_access_valid(access_valid),
      .regs_ingress_access      (access),
      .s_report_tvalid          (report_valid),
      .ingress_all_slot_idle_q  (slot_idle),
      .regs_state_write_row_q   (write_row),
      .otable_regs_read_valid_a1(otable_read_valid),
      .otable_regs_read_row_a1  (otable_read_row),
      .expo_regs_read_valid_a1  (expo_read_valid),
      .expo_regs_read_row_a1    (expo_read_row),
      .regs_kill_write_valid    (kill_write_valid),
      .regs_kill_write_level    (kill_write_level),
      .regs_kill_write_index    (kill_write_index),
      .regs_kill_write_value    (kill_write_value),
      .regs_kill_write_mask     (kill_write_mask),
      .kill_all_global_q        (kill_global),
      .kill_all_session_q       (kill_session),
      .kill_all_account_q       (kill_account),
      .kill_regs_walking_q      (kill_walking),
      .regs_audit_counter_index (counter_index),
      .audit_regs_counter_value (counter_value),
      .regs_tables_request      (tables_request),
      .regs_tables_open_bank_q  (open_bank),
      .tables_regs_reply_q      (tables_reply),
      .price_regs_response      (price_response)
  );

  // MASTER
  // A valid stays up with its payload until its handshake. The ready inputs are free.
  logic awvalid_q;
  logic wvalid_q;
  logic arvalid_q;
  logic [REG_ADDR_WIDTH-1:0] awaddr_q;
  logic [31:0] wdata_q;
  logic [REG_ADDR_WIDTH-1:0] araddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      arvalid_q <= 1'b0;
    end else begin
      awvalid_q <= s_axil_awvalid && !s_axil_awready;
      wvalid_q  <= s_axil_wvalid && !s_axil_wready;
      arvalid_q <= s_axil_arvalid && !s_axil_arready;
    end
  end

  always_ff @(posedge clk) begin
    awaddr_q <= s_axil_awaddr;
    wdata_q  <= s_axil_wdata;
    araddr_q <= s_axil_araddr;
  end

  always_comb begin
    if (checking && awvalid_q) assume (s_axil_awvalid && s_axil_awaddr == awaddr_q);
    if (checking && wvalid_q) assume (s_axil_wvalid && s_axil_wdata == wdata_q);
    if (checking && arvalid_q) assume (s_axil_arvalid && s_axil_araddr == araddr_q);
  end

  // REPORT SLOTS
  // The slot flop of ingress can be set only in the last phase of a window. The unit takes an
  // offered access there after init, when no report arrives.
  assign slot_idle = slot_idle_pick && phase_q[PHASE_REPORT_WRITE];
  assign access_taken = u_regs.access_taken;

  // STATE ACCESS IN FLIGHT
  // The access starts in the cycle after its TABLE_COMMAND write is accepted (tw). Window 1 is the
  // first window whose phase-0 cycle comes after tw.
  logic access_start;
  logic waiting_q;
  logic taken_q;
  logic [WINDOW_INDEX_WIDTH-1:0] window_q;
  logic [WINDOW_INDEX_WIDTH-1:0] window_now;
  logic [TAKEN_WIDTH-1:0] taken_age_q;

  assign access_start = u_regs.access_start;
  assign window_now   = window_q + WINDOW_INDEX_WIDTH'(phase_q[PHASE_ORDER_READ]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q   <= 1'b0;
      taken_q     <= 1'b0;
      window_q    <= '0;
      taken_age_q <= '0;
    end else if (access_start) begin
      waiting_q   <= 1'b1;
      taken_q     <= 1'b0;
      window_q    <= WINDOW_INDEX_WIDTH'(phase_q[PHASE_ORDER_READ]);
      taken_age_q <= '0;
    end else if (waiting_q) begin
      if (s_axil_bvalid) waiting_q <= 1'b0;
      if (access_taken) taken_q <= 1'b1;
      if (window_now <= LAST_WINDOW) window_q <= window_now;
      else window_q <= LAST_WINDOW + 1'b1;
      if (taken_q || access_taken) taken_age_q <= taken_age_q + 1'b1;
    end
  end

  // OFFERS
  logic offered_window;
  logic expiry_cycle;

  assign offered_window = window_now != '0 && window_now <= LAST_WINDOW;
  assign expiry_cycle   = window_now == LAST_WINDOW + 1'b1 && phase_q[PHASE_ORDER_READ];

  always_comb begin
    if (checking && phase_q[PHASE_REPORT_WRITE]) begin
      offer_in_window_a : assert (!access_valid || (waiting_q && !taken_q && offered_window));
      offer_every_window_a : assert (!(waiting_q && !taken_q && offered_window) || access_valid);
    end
  end

  // RESPONSE BOUND
  always_comb begin
    if (checking && waiting_q && !taken_q) begin
      refused_exact_a : assert (s_axil_bvalid == expiry_cycle);
      refused_error_a : assert (!s_axil_bvalid || s_axil_bresp == RESP_SLVERR);
      wait_bounded_a : assert (window_now <= LAST_WINDOW + 1'b1);
    end
    if (checking && waiting_q && taken_q) begin
      taken_bound_a : assert (taken_age_q < TAKEN_WIDTH'(TAKEN_BOUND) || s_axil_bvalid);
    end
  end

endmodule
