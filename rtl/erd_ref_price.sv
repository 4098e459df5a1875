// Reference price store written from the feed, with forwarding of beats that have not landed.
module erd_ref_price
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PHASE_WIDTH-1:0] ingress_all_phase_q,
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

  // SLOTS
  logic slot_order;
  logic slot_register;
  logic slot_feed;

  assign slot_order = ingress_all_phase_q == PHASE_ORDER_READ;
  assign slot_register = ingress_all_phase_q == PHASE_REPORT_READ;
  assign slot_feed = ingress_all_phase_q == PHASE_REPORT_WRITE;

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

  assign feed_to_arriving = feed_usable && !slot_order && !slot_feed;
  assign feed_to_landing  = feed_usable && (slot_order || slot_feed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arriving_valid_q <= 1'b0;
      landing_valid_q  <= 1'b0;
    end else begin
      if (feed_to_arriving) arriving_valid_q <= 1'b1;
      else if (slot_feed) arriving_valid_q <= 1'b0;

      if (feed_to_landing) landing_valid_q <= 1'b1;
      else if (slot_feed) landing_valid_q <= arriving_valid_q;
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
    end else if (slot_feed) begin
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
  logic command_execute;
  logic command_read;

  assign request = regs_tables_request;
  assign command_read = request.command == COMMAND_READ;
  assign command_execute = command_pending_q && slot_register && !regs_all_init_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_pending_q <= 1'b0;
    else if (request.valid && request.table_id == TABLE_REF_PRICE) command_pending_q <= 1'b1;
    else if (command_execute) command_pending_q <= 1'b0;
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
    end else if (slot_order) begin
      price_enable = order_read;
    end else if (slot_register) begin
      price_enable = command_execute;
      price_write = !command_read;
      price_address = request.row[INSTRUMENT_INDEX_WIDTH-1:0];
      price_write_data = request.data[REF_ROW_WIDTH-1:0];
    end else if (slot_feed) begin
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
  // A beat accepted in the same cycle as the order's first beat is not forwarded.
  logic order_read_q;
  logic forward;
  ref_row_t order_hold_q;

  assign forward = landing_valid_q && landing_instrument_q == order_instrument &&
      landing_phase_q < order_lane.arrival_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) order_read_q <= 1'b0;
    else if (slot_order) order_read_q <= order_read;
  end

  always_ff @(posedge clk) begin
    if (slot_register) begin
      if (!order_read_q) order_hold_q <= '0;
      else if (forward) order_hold_q <= landing_row_q;
      else order_hold_q <= price_data;
    end
    if (slot_feed) price_all_order_ref_w2 <= order_hold_q;
  end

  // REGISTER READ RESPONSE
  logic read_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_data_q <= 1'b0;
    else read_data_q <= command_execute && command_read;
  end

  assign price_regs_response = '{
          row: read_data_q ? price_data : '0,
          done: (command_execute && !command_read) || read_data_q
      };

endmodule
