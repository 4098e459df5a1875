// Egress skid buffer for client orders, with gate cancels merged at record boundaries.
module erd_egress_skid
  import erd_pkg::*;
#(
    localparam int COUNT_WIDTH = $clog2(SKID_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // CLIENT BEATS
    input  logic                   client_push_valid,
    input  logic [ BEAT_WIDTH-1:0] client_push_data,
    output logic                   client_pop,
    output logic [COUNT_WIDTH-1:0] client_free_count,

    // GATE CANCELS
    input logic kill_ingress_cancel_valid,
    // verilator lint_off UNUSEDSIGNAL
    input order_beat0_t kill_ingress_cancel_record,  // kind, type and client data are fixed
    // verilator lint_on UNUSEDSIGNAL
    output logic ingress_kill_cancel_ready,

    // EGRESS
    output logic                         m_egress_tvalid,
    input  logic                         m_egress_tready,
    output logic [       BEAT_WIDTH-1:0] m_egress_tdata,
    output logic                         m_egress_tlast,
    output logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser
);

  // Fields of a gate cancel that come from the open-order entry
  typedef struct packed {
    logic [COID_WIDTH-1:0] client_order_id;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [SESSION_FIELD_WIDTH-1:0] session;
    logic sell;
  } cancel_keys_t;

  // SKID
  logic skid_head_valid;
  logic [BEAT_WIDTH-1:0] skid_head_beat;
  logic client_second_q;  // the head is the last beat of its record
  logic [SEQUENCE_WIDTH-1:0] client_sequence_q;

  // Room is checked before a first beat is taken, so a push always finds a free entry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic skid_push_ready;
  logic [COUNT_WIDTH-1:0] skid_fill_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // CANCEL HOLD
  logic cancel_valid_q;
  logic cancel_take;
  cancel_keys_t cancel_keys_q;
  order_beat0_t cancel_beat;
  logic cancel_second_q;
  logic [SEQUENCE_WIDTH-1:0] cancel_sequence_q;

  // MERGE
  logic merge_owned_q;  // a record is on the port and not finished
  logic merge_cancel_q;  // ... and it is a gate cancel
  logic merge_last_cancel_q;  // the last finished record was a gate cancel
  logic merge_pick_cancel;
  logic merge_fire;
  logic merge_record_end;
  egress_user_t merge_user;

  // SKID
  erd_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(BEAT_WIDTH)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(client_push_valid),
      .push_ready(skid_push_ready),
      .push_data (client_push_data),
      .pop_valid (skid_head_valid),
      .pop_ready (client_pop),
      .pop_data  (skid_head_beat),
      .fill_count(skid_fill_count),
      .free_count(client_free_count)
  );

  // CLIENT RECORD POSITION
  // Every client record is pushed as exactly two beats and numbered in push order from 0, so the
  // last flag and the sequence number follow from the pops and are not stored per entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_second_q <= 1'b0;
    end else if (client_pop) begin
      client_second_q <= !client_second_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_sequence_q <= '0;
    end else if (client_pop && client_second_q) begin
      client_sequence_q <= client_sequence_q + 1'b1;
    end
  end

  // CANCEL HOLD
  assign ingress_kill_cancel_ready = !cancel_valid_q;
  assign cancel_take = kill_ingress_cancel_valid && ingress_kill_cancel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
    end else if (cancel_take || (merge_record_end && merge_pick_cancel)) begin
      cancel_valid_q <= cancel_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_take) begin
      cancel_keys_q.client_order_id <= kill_ingress_cancel_record.client_order_id;
      cancel_keys_q.instrument      <= kill_ingress_cancel_record.instrument;
      cancel_keys_q.account         <= kill_ingress_cancel_record.account;
      cancel_keys_q.session         <= kill_ingress_cancel_record.session;
      cancel_keys_q.sell            <= kill_ingress_cancel_record.side != SIDE_BUY;
    end
  end

  always_comb begin
    cancel_beat                 = '0;
    cancel_beat.kind            = KIND_ORDER;
    cancel_beat.order_type      = ORDER_CANCEL;
    cancel_beat.side            = cancel_keys_q.sell ? SIDE_SELL : SIDE_BUY;
    cancel_beat.session         = cancel_keys_q.session;
    cancel_beat.account         = cancel_keys_q.account;
    cancel_beat.instrument      = cancel_keys_q.instrument;
    cancel_beat.client_order_id = cancel_keys_q.client_order_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_second_q <= 1'b0;
    end else if (merge_fire && merge_pick_cancel) begin
      cancel_second_q <= !cancel_second_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_sequence_q <= '0;
    end else if (merge_record_end && merge_pick_cancel) begin
      cancel_sequence_q <= cancel_sequence_q + 1'b1;
    end
  end

  // MERGE
  // A waiting cancel and a waiting client record alternate at record boundaries. The choice is
  // held from the first cycle a record shows on the port until its last beat leaves.
  assign merge_pick_cancel = merge_owned_q ? merge_cancel_q
      : cancel_valid_q && (!skid_head_valid || !merge_last_cancel_q);

  assign m_egress_tvalid = merge_pick_cancel ? cancel_valid_q : skid_head_valid;
  assign merge_fire = m_egress_tvalid && m_egress_tready;
  assign merge_record_end = merge_fire && m_egress_tlast;
  assign client_pop = merge_fire && !merge_pick_cancel;

  always_comb begin
    if (merge_pick_cancel) begin
      m_egress_tdata = cancel_second_q ? '0 : BEAT_WIDTH'(cancel_beat);
      m_egress_tlast = cancel_second_q;
      merge_user.sequence_number = cancel_sequence_q;
      merge_user.gate_originated = 1'b1;
    end else begin
      m_egress_tdata = skid_head_beat;
      m_egress_tlast = client_second_q;
      merge_user.sequence_number = client_sequence_q;
      merge_user.gate_originated = 1'b0;
    end
  end

  assign m_egress_tuser = merge_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_owned_q  <= 1'b0;
      merge_cancel_q <= 1'b0;
    end else if (m_egress_tvalid) begin
      merge_owned_q  <= !merge_record_end;
      merge_cancel_q <= merge_pick_cancel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_last_cancel_q <= 1'b0;
    end else if (merge_record_end) begin
      merge_last_cancel_q <= merge_pick_cancel;
    end
  end

endmodule
