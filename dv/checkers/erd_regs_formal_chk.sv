module erd_regs_formal_chk
  import erd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] phase_q,
    input logic                   regs_ingress_open_q,
    input logic                   regs_ingress_access_valid,
    input logic                   access_taken,
    input logic                   s_axil_bvalid,
    input logic [            1:0] s_axil_bresp,
    input logic                   access_start
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WINDOW_INDEX_WIDTH = $clog2(ACCESS_WAIT_WINDOWS + 2);
  localparam logic [WINDOW_INDEX_WIDTH-1:0] LAST_WINDOW = WINDOW_INDEX_WIDTH'(ACCESS_WAIT_WINDOWS);
  localparam int unsigned TAKEN_BOUND = 5 * PHASES + 1;
  localparam int unsigned TAKEN_WIDTH = $clog2(TAKEN_BOUND + 2);

  logic window_start;
  logic window_end;

  assign window_start = phase_q == PHASE_ORDER_READ;
  assign window_end   = phase_q == PHASE_REPORT_WRITE;

  // STATE ACCESS IN FLIGHT
  // Window 1 is the first window whose phase-0 cycle comes after the accepted TABLE_COMMAND write.
  logic waiting_q;
  logic taken_q;
  logic [WINDOW_INDEX_WIDTH-1:0] window_q;
  logic [WINDOW_INDEX_WIDTH-1:0] window_now;
  logic [TAKEN_WIDTH-1:0] taken_age_q;

  assign window_now = window_q + WINDOW_INDEX_WIDTH'(window_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q   <= 1'b0;
      taken_q     <= 1'b0;
      window_q    <= '0;
      taken_age_q <= '0;
    end else if (access_start) begin
      waiting_q   <= 1'b1;
      taken_q     <= 1'b0;
      window_q    <= WINDOW_INDEX_WIDTH'(window_start);
      taken_age_q <= '0;
    end else if (waiting_q) begin
      if (s_axil_bvalid) waiting_q <= 1'b0;
      if (access_taken) taken_q <= 1'b1;
      if (window_now <= LAST_WINDOW) window_q <= window_now;
      else window_q <= LAST_WINDOW + 1'b1;
      if ((taken_q || access_taken) && taken_age_q <= TAKEN_WIDTH'(TAKEN_BOUND)) begin
        taken_age_q <= taken_age_q + 1'b1;
      end
    end
  end

  logic offered_window;
  logic expiry_cycle;

  assign offered_window = window_now != '0 && window_now <= LAST_WINDOW;
  assign expiry_cycle   = window_now == LAST_WINDOW + 1'b1 && window_start;

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // REPORT SLOTS, assumed by the proof
  taken_at_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_taken |-> regs_ingress_access_valid && window_end && regs_ingress_open_q);

  // OFFERS
  offer_in_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_end && regs_ingress_access_valid |-> waiting_q && !taken_q && offered_window);
  offer_every_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_end && waiting_q && !taken_q && offered_window |-> regs_ingress_access_valid);

  // RESPONSE BOUND
  refused_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q && !taken_q |-> s_axil_bvalid == expiry_cycle);
  refused_error_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q && !taken_q && s_axil_bvalid |-> s_axil_bresp == RESP_SLVERR);
  taken_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q && taken_q |-> taken_age_q < TAKEN_WIDTH'(TAKEN_BOUND) || s_axil_bvalid);

  // verilator lint_on SYNCASYNCNET

endmodule
