module erd_formal_lanes
  import erd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  lane_t                      order_arrival,
    input  lane_t                      report_arrival,
    input  logic                       write_row_valid,
    output logic                       checking,
    output logic  [        PHASES-1:0] phase_q,
    output logic                       init_active_q,
    output logic  [INIT_ROW_WIDTH-1:0] init_row_q,
    output logic                       cleared_q,
    output lane_t                      order_w2_q,
    output lane_t                      order_w3_q,
    output lane_t                      order_w4_q,
    output lane_t                      report_w2_q,
    output lane_t                      report_w3_q,
    output lane_t                      report_w4_q
);

  localparam logic [INIT_ROW_WIDTH-1:0] INIT_LAST_ROW = INIT_ROW_WIDTH'(INIT_ROWS - 1);

  // RESET AND PHASE
  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  (phase_q)
  );

  // INIT, as the register block runs it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
      cleared_q     <= 1'b0;
    end else begin
      if (init_active_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == INIT_LAST_ROW) init_active_q <= 1'b0;
      end
      if (phase_q[0] && !init_active_q) cleared_q <= 1'b1;
    end
  end

  // LANES
  // A new pair of events enters w2 at every window end and moves on by one round per window.
  // Orders, reports, walker visits and state-table accesses take the forms that ingress gives them.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_w2_q  <= LANE_IDLE;
      order_w3_q  <= LANE_IDLE;
      order_w4_q  <= LANE_IDLE;
      report_w2_q <= LANE_IDLE;
      report_w3_q <= LANE_IDLE;
      report_w4_q <= LANE_IDLE;
    end else if (phase_q[3]) begin
      order_w2_q  <= order_arrival;
      order_w3_q  <= order_w2_q;
      order_w4_q  <= order_w3_q;
      report_w2_q <= report_arrival;
      report_w3_q <= report_w2_q;
      report_w4_q <= report_w3_q;
    end
  end

  function automatic logic order_form(lane_t lane);
    if (lane.kind == EVENT_NONE) return lane == LANE_IDLE;
    return lane.kind == EVENT_ORDER && lane.access == '0 && lane.request == '0
        && lane.arrival_phase == lane.arrival_cycle[PHASE_WIDTH-1:0]
        && lane.bad_field == (lane.event_type > ORDER_REPLACE || lane.side > SIDE_SELL);
  endfunction

  function automatic logic report_form(lane_t lane);
    lane_t fill;
    logic [23:0] row_limit;
    fill = LANE_IDLE;
    fill.kind = lane.kind;
    fill.arrival_cycle = lane.arrival_cycle;
    fill.arrival_phase = lane.arrival_phase;
    fill.tod = lane.tod;
    fill.access = lane.access;
    case (lane.access.table_id)
      TABLE_OPEN_ORDER: row_limit = 24'(OPEN_SETS);
      TABLE_POSITION: row_limit = 24'(POSITION_SETS);
      default: row_limit = 24'(ACCOUNTS);
    endcase
    case (lane.kind)
      EVENT_NONE: return lane == LANE_IDLE;
      EVENT_REPORT: begin
        return lane.access == '0 && lane.side == '0 && lane.killed == KILL_NONE
            && !lane.disabled && lane.arrival_phase == lane.arrival_cycle[PHASE_WIDTH-1:0]
            && lane.bad_field == (lane.event_type > REPORT_UNSOLICITED
                                  || lane.request > ORDER_REPLACE);
      end
      EVENT_VISIT: begin
        return lane == fill && lane.arrival_phase == PHASE_REPORT_WRITE
            && lane.arrival_cycle[PHASE_WIDTH-1:0] == PHASE_REPORT_WRITE
            && lane.access.table_id == TABLE_OPEN_ORDER && !lane.access.write
            && lane.access.way == '0 && lane.access.row < 24'(OPEN_SETS);
      end
      EVENT_ACCESS: begin
        return lane == fill && lane.arrival_phase == PHASE_REPORT_WRITE
            && lane.arrival_cycle[PHASE_WIDTH-1:0] == PHASE_REPORT_WRITE
            && lane.access.table_id inside {TABLE_OPEN_ORDER, TABLE_POSITION, TABLE_ACCOUNT_STATE}
            && lane.access.row < row_limit;
      end
      default: return 1'b0;
    endcase
  endfunction

  // SMALL VALUES
  function automatic logic small_values(lane_t lane);
    return lane.client_order_id < 64'd8 && lane.session < 8'd2 && lane.account < 16'd4
        && lane.instrument < 16'd4 && lane.quantity < 32'd4 && lane.price == '0 && lane.tod == '0
        && lane.sequence_number == '0 && lane.arrival_cycle[CYCLE_STAMP_WIDTH-1:PHASE_WIDTH] == '0;
  endfunction

  always_comb begin
    if (checking) begin
      assume (small_values(order_arrival));
      assume (small_values(report_arrival));
    end
  end

  // Streams are closed during init.
  always_comb begin
    if (checking) begin
      assume (order_form(order_arrival));
      assume (report_form(report_arrival));
      if (init_active_q) assume (order_arrival.kind == EVENT_NONE);
      if (init_active_q) assume (report_arrival.kind == EVENT_NONE);
    end
  end

  // A register write puts no valid row into the table, because software owns the keys of the rows
  // it writes.
  always_comb begin
    if (checking) assume (!write_row_valid);
  end

endmodule
