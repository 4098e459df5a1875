// Position and account images of the round for both outcomes of its order, at L3.
module erd_exposure_update
  import erd_pkg::*;
#(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2
) (
    // ROUND
    // verilator lint_off UNUSEDSIGNAL
    input lane_t order_lane,
    input lane_t report_lane,
    // verilator lint_on UNUSEDSIGNAL
    input logic  report_first,
    input logic  order_moves,
    input logic  writes_bucket,
    input logic  report_event,
    input logic  fill,
    input logic  report_account_write,
    input logic  report_position_write,
    input logic  same_account,
    input logic  same_position,
    input logic  same_position_set,
    input logic  same_entry,

    // verilator lint_off UNUSEDSIGNAL
    input reservation_t                order_change,
    input reservation_t [OUTCOMES-1:0] report_change,
    // verilator lint_on UNUSEDSIGNAL

    // RESOLVED ROWS
    input logic            [LANES-1:0]                position_found,
    input logic            [LANES-1:0][WAY_WIDTH-1:0] position_way,
    // verilator lint_off UNUSEDSIGNAL
    input logic            [LANES-1:0][     WAYS-1:0] position_valid,
    // verilator lint_on UNUSEDSIGNAL
    input account_state_t  [LANES-1:0]                account,
    input position_entry_t                            write_position,
    input account_state_t                             write_account,

    // L1 AND L2 RESULTS
    input logic        [NOTIONAL_WIDTH-1:0]                     executed_fill,
    input logic        [   TOKEN_WIDTH-1:0]                     level_kept,
    input logic        [   TOKEN_WIDTH-1:0]                     level_taken,
    input logic signed [POSITION_WIDTH-1:0]                     order_net,
    input logic        [POSITION_WIDTH-1:0]                     order_open_buy,
    input logic        [POSITION_WIDTH-1:0]                     order_open_sell,
    input logic signed [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_net,
    input logic        [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_buy,
    input logic        [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_sell,
    input logic        [NOTIONAL_WIDTH-1:0]                     order_open_low,
    input logic        [NOTIONAL_WIDTH-1:0]                     order_open_high,
    input logic        [      OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_low,
    input logic        [      OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_high,
    input logic                                                 order_floor_wins,
    input logic        [      OUTCOMES-1:0]                     report_floor_wins,

    // POSITION IMAGES
    output position_entry_t                                position_order_image,
    output logic                                           position_order_writes,
    output logic            [WAY_WIDTH-1:0]                position_order_way,
    output position_entry_t [ OUTCOMES-1:0]                position_report_image,
    output logic            [ OUTCOMES-1:0]                position_report_writes,
    output logic            [ OUTCOMES-1:0][WAY_WIDTH-1:0] position_report_way,

    // ACCOUNT IMAGES, per lane and outcome
    output account_state_t [LANES-1:0][OUTCOMES-1:0] account_image,
    output logic           [LANES-1:0][OUTCOMES-1:0] account_image_writes,

    // ORDER'S POSITION ENTRY after an earlier report
    output logic order_found,
    output logic order_position_room
);

  localparam int LANE_ORDER = 0;
  localparam int LANE_REPORT = 1;
  localparam int REJECT = 0;
  localparam int ACCEPT = 1;

  // REPORT FIRST ON THE ORDER'S SET
  // The report's image of its way replaces that way in the order's view, so a way freed or filled
  // by the report is seen by the order.
  logic report_covers;
  logic report_valid_after;
  logic report_match_after;
  logic [WAYS-1:0] valid_after;
  logic [WAY_WIDTH-1:0] found_way;
  logic [WAY_WIDTH-1:0] free_way;

  assign report_covers = report_first && same_position_set
      && ((report_event && report_change[REJECT].applies && position_found[LANE_REPORT])
          || report_position_write);

  always_comb begin
    if (report_position_write) begin
      report_valid_after = write_position.valid;
      report_match_after = write_position.valid && write_position.account == order_lane.account
          && write_position.instrument == order_lane.instrument;
    end else begin
      report_valid_after = report_net[REJECT] != '0 || report_open_buy[REJECT] != '0
          || report_open_sell[REJECT] != '0;
      report_match_after = report_valid_after && same_position;
    end

    valid_after = position_valid[LANE_ORDER];
    order_found = position_found[LANE_ORDER];
    found_way   = position_way[LANE_ORDER];
    if (report_covers) begin
      valid_after[position_way[LANE_REPORT]] = report_valid_after;
      if (!position_found[LANE_ORDER] || position_way[LANE_ORDER] == position_way[LANE_REPORT]) begin
        order_found = report_match_after;
        found_way   = position_way[LANE_REPORT];
      end
    end

    free_way = lowest_free_way(valid_after);
  end

  assign order_position_room = valid_after != '1;

  // POSITION IMAGES
  function automatic position_entry_t position_image(
      input logic [ACCOUNT_FIELD_WIDTH-1:0] account_field,
      input logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument_field,
      input logic [POSITION_WIDTH-1:0] net, input logic [POSITION_WIDTH-1:0] open_buy,
      input logic [POSITION_WIDTH-1:0] open_sell);
    position_entry_t image;
    image.valid = net != '0 || open_buy != '0 || open_sell != '0;
    image.account = account_field;
    image.instrument = instrument_field;
    image.net = net;
    image.open_buy = open_buy;
    image.open_sell = open_sell;
    return image;
  endfunction

  assign position_order_image = position_image(
      order_lane.account, order_lane.instrument, order_net, order_open_buy, order_open_sell
  );
  assign position_order_way = order_found ? found_way : free_way;
  assign position_order_writes = order_moves;

  always_comb begin
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      logic inserted_first;
      inserted_first = outcome == ACCEPT && !report_first && same_position
          && !position_found[LANE_REPORT];
      if (report_position_write) begin
        position_report_image[outcome]  = write_position;
        position_report_way[outcome]    = position_way[LANE_REPORT];
        position_report_writes[outcome] = 1'b1;
      end else begin
        position_report_image[outcome] = position_image(
          report_lane.account,
          report_lane.instrument,
          report_net[outcome],
          report_open_buy[outcome],
          report_open_sell[outcome]
        );
        position_report_way[outcome] = inserted_first ? position_order_way
                                                      : position_way[LANE_REPORT];
        position_report_writes[outcome] = report_event && report_change[outcome].applies
            && (position_found[LANE_REPORT] || inserted_first);
      end
    end
  end

  // ACCOUNT IMAGES
  // One released term can be floored. Its compare picks the sum that used the floor.
  logic order_high;
  logic [NOTIONAL_WIDTH-1:0] order_open;
  logic [OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open;

  always_comb begin
    if (same_entry && order_change.notional_floored) order_high = order_floor_wins;
    else if (report_first && same_account && report_change[REJECT].applies
             && report_change[REJECT].notional_floored)
      order_high = report_floor_wins[REJECT];
    else order_high = 1'b0;
    order_open = order_high ? order_open_high : order_open_low;
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      report_open[outcome] = report_change[outcome].notional_floored
          && report_floor_wins[outcome] ? report_open_high[outcome] : report_open_low[outcome];
    end
  end

  function automatic account_state_t bucket_written(input account_state_t row,
                                                    input logic [TOKEN_WIDTH-1:0] level);
    account_state_t result;
    result = row;
    if (writes_bucket) begin
      result.bucket_time  = order_lane.tod;
      result.bucket_level = level;
    end
    return result;
  endfunction

  // Report images, reject outcome first: it is also the order's start when the report came first.
  account_state_t [OUTCOMES-1:0] report_account;
  account_state_t [OUTCOMES-1:0] order_account;
  account_state_t order_base;

  always_comb begin
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      account_state_t row;
      row = account[LANE_REPORT];
      if (report_account_write) begin
        row = write_account;
      end else if (report_event && report_change[outcome].applies) begin
        row.open_notional = report_open[outcome];
        if (fill) row.executed_notional = executed_fill;
      end
      if (!report_first && same_account && !report_account_write) begin
        row = bucket_written(row, outcome == ACCEPT && order_moves ? level_taken : level_kept);
      end
      report_account[outcome] = row;
      account_image_writes[LANE_REPORT][outcome] = report_account_write
          || (report_event && report_change[outcome].applies
              && report_lane.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS));
    end
  end

  always_comb begin
    order_base = report_first && same_account ? report_account[REJECT] : account[LANE_ORDER];
    order_account[REJECT] = bucket_written(order_base, level_kept);
    order_account[ACCEPT] = bucket_written(order_base, order_moves ? level_taken : level_kept);
    order_account[ACCEPT].open_notional = order_open;
    account_image_writes[LANE_ORDER] = {2{writes_bucket}};
  end

  assign account_image = {report_account, order_account};

endmodule
