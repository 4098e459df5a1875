// Reference price store written from the feed, with forwarding of beats that have not landed.
module erd_ref_price
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lane_t ingress_all_order_w1,

    // FEED
    input logic                        ingress_price_valid_q,
    input ref_beat_t                   ingress_price_beat_q,
    input logic      [  TOD_WIDTH-1:0] ingress_price_tod_q,
    input logic      [PHASE_WIDTH-1:0] ingress_price_phase_q,

    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    // REGISTER ACCESS
    input  table_request_t  regs_tables_request,
    output price_response_t price_regs_response,

    output ref_row_t price_all_order_ref_w2
);

  localparam logic [INSTRUMENT_FIELD_WIDTH-1:0] INSTRUMENT_LIMIT =
      INSTRUMENT_FIELD_WIDTH'(INSTRUMENTS);

  localparam int unsigned READ_LATENCY = 2;  // RAM request to read data

  // SLOTS
  // Every RAM read returns two cycles after its request. Register commands are issued at phase 0,
  // one cycle ahead of their done, and the order reads at phase 1 for its row at phase 3.
  // verilator lint_off UNUSEDSIGNAL
  logic [PHASE_WIDTH-1:0] phase;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic [     PHASES-1:0] phase_one_hot;
  logic                   phase_0;  // commands, feed beats of phase 3
  logic                   phase_1;  // order read
  logic                   phase_2;  // forward decision
  logic                   phase_3;  // landing write, order row published

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_q        (phase),
      .phase_one_hot_q(phase_one_hot)
  );

  assign phase_0 = phase_one_hot[PHASE_ORDER_READ];
  assign phase_1 = phase_one_hot[PHASE_REPORT_READ];
  assign phase_2 = phase_one_hot[PHASE_ORDER_WRITE];
  assign phase_3 = phase_one_hot[PHASE_REPORT_WRITE];

  // FEED BEAT
  // verilator lint_off UNUSEDSIGNAL
  ref_beat_t feed_beat;  // reserved bits unused
  // verilator lint_on UNUSEDSIGNAL
  logic feed_usable;
  ref_row_t feed_row;

  assign feed_beat = ingress_price_beat_q;
  assign feed_usable = ingress_price_valid_q && feed_beat.kind == KIND_REF_PRICE &&
      feed_beat.instrument < INSTRUMENT_LIMIT;

  always_comb begin
    feed_row = '0;
    if (!feed_beat.flags[REF_FLAG_CLEAR]) begin
      feed_row.stamp = ingress_price_tod_q;
      feed_row.price = feed_beat.price;
      feed_row.valid = 1'b1;
    end
  end

  // FEED STAGES
  // Every beat of window F lands at phase 3 of window F+1, so an order of window F reads the array
  // after every earlier window has landed and only the beat of its own window can be missing. That
  // beat waits in the landing stage while the order reads. A beat of phases 0 and 1 waits in the
  // arriving stage until the window ends, and a beat of phase 2 or 3 goes straight to landing.
  logic                                  arriving_valid_q;
  logic     [INSTRUMENT_INDEX_WIDTH-1:0] arriving_instrument_q;
  logic     [           PHASE_WIDTH-1:0] arriving_phase_q;
  ref_row_t                              arriving_row_q;
  logic                                  landing_valid_q;
  logic     [INSTRUMENT_INDEX_WIDTH-1:0] landing_instrument_q;
  logic     [           PHASE_WIDTH-1:0] landing_phase_q;
  ref_row_t                              landing_row_q;
  logic                                  feed_to_arriving;
  logic                                  feed_to_landing;

  assign feed_to_arriving = feed_usable && !phase_0 && !phase_3;
  assign feed_to_landing  = feed_usable && (phase_0 || phase_3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arriving_valid_q <= 1'b0;
      landing_valid_q  <= 1'b0;
    end else begin
      if (feed_to_arriving) arriving_valid_q <= 1'b1;
      else if (phase_3) arriving_valid_q <= 1'b0;

      if (feed_to_landing) landing_valid_q <= 1'b1;
      else if (phase_3) landing_valid_q <= arriving_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_to_arriving) begin
      arriving_instrument_q <= feed_beat.instrument[INSTRUMENT_INDEX_WIDTH-1:0];
      arriving_phase_q <= ingress_price_phase_q;
      arriving_row_q <= feed_row;
    end

    if (feed_to_landing) begin
      landing_instrument_q <= feed_beat.instrument[INSTRUMENT_INDEX_WIDTH-1:0];
      landing_phase_q <= ingress_price_phase_q;
      landing_row_q <= feed_row;
    end else if (phase_3) begin
      landing_instrument_q <= arriving_instrument_q;
      landing_phase_q <= arriving_phase_q;
      landing_row_q <= arriving_row_q;
    end
  end

  // REGISTER COMMANDS
  // verilator lint_off UNUSEDSIGNAL
  table_request_t request;  // row and data above this table's width unused
  // verilator lint_on UNUSEDSIGNAL
  logic command_pending_q;
  logic command_ours;
  logic command_read;
  logic command_issue;

  assign request = regs_tables_request;
  assign command_ours = request.table_id == TABLE_REF_PRICE;
  assign command_read = request.command == COMMAND_READ;
  assign command_issue = (command_pending_q || (request.valid && command_ours)) && phase_0 &&
      !regs_all_init_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_pending_q <= 1'b0;
    else if (command_issue) command_pending_q <= 1'b0;
    else if (request.valid && command_ours) command_pending_q <= 1'b1;
  end

  // PRICE RAM
  // verilator lint_off UNUSEDSIGNAL
  lane_t order_lane;  // keys, kind and arrival phase only
  // verilator lint_on UNUSEDSIGNAL
  logic order_read;
  logic [INSTRUMENT_INDEX_WIDTH-1:0] order_instrument;
  logic price_enable;
  logic price_write;
  logic [INSTRUMENT_INDEX_WIDTH-1:0] price_address;
  ref_row_t price_write_data;
  ref_row_t price_data;

  assign order_lane = ingress_all_order_w1;
  assign order_read = order_lane.kind != EVENT_NONE && order_lane.instrument < INSTRUMENT_LIMIT;
  assign order_instrument = order_lane.instrument[INSTRUMENT_INDEX_WIDTH-1:0];

  always_comb begin
    price_enable = 1'b0;
    price_write = 1'b0;
    price_address = order_instrument;
    price_write_data = '0;
    if (regs_all_init_active_q) begin
      price_enable  = 32'(regs_all_init_row_q) < INSTRUMENTS;
      price_write   = 1'b1;
      price_address = INSTRUMENT_INDEX_WIDTH'(regs_all_init_row_q);
    end else if (phase_0) begin
      price_enable = command_issue;
      price_write = !command_read;
      price_address = request.row[INSTRUMENT_INDEX_WIDTH-1:0];
      price_write_data = request.data[REF_ROW_WIDTH-1:0];
    end else if (phase_1) begin
      price_enable = order_read;
    end else if (phase_3) begin
      price_enable = landing_valid_q;
      price_write = 1'b1;
      price_address = landing_instrument_q;
      price_write_data = landing_row_q;
    end
  end

  erd_sram_sp #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(REF_ROW_WIDTH)
  ) u_price_ram (
      .clk           (clk),
      .ram_enable    (price_enable),
      .ram_write     (price_write),
      .ram_address   (price_address),
      .ram_write_data(price_write_data),
      .ram_read_data (price_data)
  );

  // ORDER LANE
  // The landing stage holds the beat of the order's own window from phase 1 to phase 3, so the
  // forward decision is registered at phase 2 and only selects at phase 3. A beat accepted in the
  // same cycle as the order's first beat is not forwarded.
  logic forward_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else if (phase_2) begin
      forward_q <= landing_valid_q && landing_instrument_q == order_instrument &&
          landing_phase_q < order_lane.arrival_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_3) begin
      if (!order_read) price_all_order_ref_w2 <= '0;
      else if (forward_q) price_all_order_ref_w2 <= landing_row_q;
      else price_all_order_ref_w2 <= price_data;
    end
  end

  // REGISTER READ RESPONSE
  // Done is decided a cycle ahead from the read stage before the last, so it leaves from one flop.
  logic [READ_LATENCY-1:0] read_issue_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q <= '0;
      done_q <= 1'b0;
    end else begin
      read_issue_q <= {read_issue_q[READ_LATENCY-2:0], command_issue && command_read};
      done_q <= (command_issue && !command_read) || read_issue_q[READ_LATENCY-2];
    end
  end

  assign price_regs_response = '{
          row: read_issue_q[READ_LATENCY-1] ? price_data : '0,
          done: done_q
      };

endmodule
