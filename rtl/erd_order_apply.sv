// Open-order decision and accept image of one event in its a0 cycle.
module erd_order_apply
  import erd_pkg::*;
(
    input logic  apply_valid,
    input logic  apply_report,
    // Records below are read only for the fields this step needs.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t apply_event,

    // FORWARDED SET
    input order_candidate_t                 candidate,
    input logic                             bypass_valid,
    input logic             [WAY_WIDTH-1:0] bypass_way,
    input order_entry_t                     bypass_row,
    input logic                             bypass_killed,

    input order_products_t order_products,
    input report_effect_t  report_effect,
    // verilator lint_on UNUSEDSIGNAL
    input order_entry_t    write_row,

    // REPORT PROCESSOR
    output logic         report_hit,
    output order_entry_t report_entry,

    // EXPOSURE
    output logic         expo_hit,
    output order_entry_t expo_old_entry,
    output order_entry_t expo_new_entry,

    // RESULT
    output order_flags_t                 flags,
    output order_entry_t                 image_row,
    output logic         [WAY_WIDTH-1:0] image_way,
    output logic                         image_change,
    output logic                         visit_mark,
    output logic                         visit_done,
    output logic                         regs_read
);

  // EVENT KIND
  logic is_order;
  logic is_report;
  logic is_visit;
  logic is_access;
  logic is_new;
  logic is_cancel;
  logic is_replace;
  logic malformed;

  assign is_order = apply_valid && !apply_report && apply_event.kind == EVENT_ORDER;
  assign is_report = apply_valid && apply_report && apply_event.kind == EVENT_REPORT;
  assign is_visit = apply_valid && apply_report && apply_event.kind == EVENT_VISIT;
  assign is_access = apply_valid && apply_report && apply_event.kind == EVENT_ACCESS
      && apply_event.access.table_id == TABLE_OPEN_ORDER;
  assign is_new = is_order && apply_event.event_type == ORDER_NEW;
  assign is_cancel = is_order && apply_event.event_type == ORDER_CANCEL;
  assign is_replace = is_order && apply_event.event_type == ORDER_REPLACE;
  assign malformed = apply_event.framing_error || apply_event.bad_field;

  // BYPASS WAY
  logic bypass_key_match;
  logic bypass_markable;
  logic bypass_wanted;

  assign bypass_key_match = bypass_valid && bypass_row.valid
      && apply_event.session[SESSION_FIELD_WIDTH-1:SESSION_INDEX_WIDTH] == '0
      && bypass_row.session == apply_event.session[SESSION_INDEX_WIDTH-1:0]
      && bypass_row.client_order_id == apply_event.client_order_id;
  assign bypass_markable = bypass_valid && bypass_row.valid && !bypass_row.cancel_requested
      && !bypass_row.cancel_pending
      && bypass_killed;

  always_comb begin
    if (is_visit) bypass_wanted = bypass_markable;
    else if (is_access) bypass_wanted = bypass_valid && bypass_way == apply_event.access.way;
    else bypass_wanted = bypass_key_match;
  end

  // WINNING WAY
  // The lower way wins when both the reduced row and the bypass row qualify.
  logic candidate_kept;
  logic take_bypass;
  logic found;
  logic [WAY_WIDTH-1:0] found_way;
  order_entry_t found_row;
  logic full_match;

  assign candidate_kept = candidate.row_hit && !(bypass_valid && bypass_way == candidate.row_way);
  assign take_bypass = bypass_wanted && (!candidate_kept || bypass_way < candidate.row_way);
  assign found = candidate_kept || bypass_wanted;
  assign found_way = take_bypass ? bypass_way : candidate.row_way;
  assign found_row = take_bypass ? bypass_row : candidate.row;
  assign full_match = found && found_row.account == apply_event.account
      && found_row.instrument == apply_event.instrument;

  // FREE WAY
  logic [WAYS-1:0] way_valid;
  logic [WAY_WIDTH-1:0] free_way;
  logic set_full;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_valid[way] = bypass_valid && bypass_way == WAY_WIDTH'(way)
          ? bypass_row.valid : candidate.way_valid[way];
    end
    free_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!way_valid[way]) free_way = WAY_WIDTH'(way);
    end
  end

  assign set_full = &way_valid;

  // ORDER FLAGS
  always_comb begin
    flags = '0;
    flags.duplicate = is_new && found;
    flags.set_full = is_new && set_full;
    flags.unknown_order = (is_cancel || is_replace) && !full_match;
    flags.cancel_pending = (is_cancel || is_replace) && full_match && found_row.cancel_pending;
    flags.replace_pending = is_replace && full_match && found_row.replace_pending;
  end

  // INSERT IMAGE
  order_entry_t insert_row;

  always_comb begin
    insert_row = '0;
    insert_row.valid = 1'b1;
    insert_row.session = apply_event.session[SESSION_INDEX_WIDTH-1:0];
    insert_row.client_order_id = apply_event.client_order_id;
    insert_row.account = apply_event.account;
    insert_row.instrument = apply_event.instrument;
    insert_row.side = apply_event.side == SIDE_SELL;
    insert_row.live.price = apply_event.price;
    insert_row.live.leaves = apply_event.quantity;
    insert_row.live.unit_notional = order_products.unit_notional;
    insert_row.live.open_notional = order_products.notional;
  end

  // ACCEPT IMAGE
  always_comb begin
    image_row = found_row;
    image_way = found_way;
    image_change = 1'b0;
    visit_mark = 1'b0;
    visit_done = 1'b0;
    regs_read = 1'b0;

    if (is_new) begin
      image_row = insert_row;
      image_way = free_way;
      image_change = !found && !set_full;
    end else if (is_cancel) begin
      image_row.cancel_pending = 1'b1;
      image_change = full_match && !found_row.cancel_pending;
    end else if (is_replace) begin
      image_row.replace_pending = 1'b1;
      image_row.requested.leaves = apply_event.quantity;
      image_row.requested.open_notional = order_products.notional;
      image_change = full_match && !found_row.cancel_pending && !found_row.replace_pending;
    end else if (is_report) begin
      image_row = report_effect.entry;
      image_change = report_hit && report_effect.change;
    end else if (is_visit) begin
      image_row.cancel_requested = 1'b1;
      image_row.cancel_pending = 1'b1;
      image_change = found;
      visit_mark = found;
      visit_done = !found;
    end else if (is_access) begin
      image_way = apply_event.access.way;
      if (apply_event.access.write) begin
        image_row = write_row;
        image_change = 1'b1;
      end else begin
        regs_read = 1'b1;
      end
    end
  end

  // REPORT MATCH
  assign report_hit   = is_report && !malformed && full_match;
  assign report_entry = found_row;

  // EXPOSURE VIEW
  always_comb begin
    expo_hit = 1'b0;
    expo_old_entry = '0;
    expo_new_entry = '0;
    if ((is_cancel || is_replace || is_report) && full_match && !(is_report && malformed)) begin
      expo_hit = 1'b1;
      expo_old_entry = found_row;
    end
    if (is_order || is_report) begin
      expo_new_entry = image_change ? image_row : expo_old_entry;
    end
  end

endmodule
