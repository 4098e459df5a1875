// Cross-lane decisions of a round on the open-order table: who acts on which way, and the flags.
module erd_order_apply
  import erd_pkg::*;
(
    // ROUND
    // The lanes are read only for keys, types and terms.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t            order_lane,
    input lane_t            report_lane,
    input order_products_t  order_products,
    input report_products_t report_products,
    // verilator lint_on UNUSEDSIGNAL
    input logic             report_first,
    input logic             shared_set,
    input logic             insert_key_match, // new order and a sound report of its key

    // RESOLVED VIEWS, L1
    // verilator lint_off UNUSEDSIGNAL
    input way_bits_t                    order_bits,
    input logic                         order_hit,
    input logic         [WAY_WIDTH-1:0] order_way,
    input order_entry_t                 order_entry,
    input logic         [WAY_WIDTH-1:0] order_free_way,
    input way_bits_t                    report_bits,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         report_hit,
    input logic         [WAY_WIDTH-1:0] report_way,
    input logic                         report_second_hit,
    input logic         [WAY_WIDTH-1:0] report_second_way,
    input logic                         order_killed,       // scope of the order's own keys

    // L1 RESULTS
    output logic report_hit_reject,
    output logic report_hit_accept,
    output logic insert_accept,
    output logic cancel_accept,
    output logic replace_accept,
    output logic visit_mark_reject,
    output logic visit_mark_accept,
    output logic [WAY_WIDTH-1:0] visit_way_accept,
    output logic visit_second_accept,  // the accept outcome marks the second way
    output logic visit_order_accept,  // and marks it on the order's image
    output logic access_order_accept,  // the accept outcome reads the order's image
    output logic same_entry,
    output reservation_t order_reservation,

    // REPORT POST-IMAGE, L2 (report first)
    // verilator lint_off UNUSEDSIGNAL
    input report_flags_t report_flags_l2,
    input order_entry_t  write_row,
    // verilator lint_on UNUSEDSIGNAL
    input logic          write_row_match,  // written row has the order's key
    input logic          write_row_place,

    // L2 RESULTS
    output order_flags_t order_flags,
    output logic order_writes,  // accept image holds a change
    output logic order_holds,  // reject image covers the entry
    output logic [WAY_WIDTH-1:0] order_target,
    output logic order_from_report  // entry before the order is the report's
);

  // EVENT KINDS
  logic order_present;
  logic order_new;
  logic order_cancel;
  logic order_replace;
  logic order_named;
  logic report_event;
  logic visit_event;
  logic access_event;
  logic access_write;
  logic place_equal;

  assign order_present = order_lane.kind == EVENT_ORDER;
  assign order_new = order_present && order_lane.event_type == ORDER_NEW;
  assign order_cancel = order_present && order_lane.event_type == ORDER_CANCEL;
  assign order_replace = order_present && order_lane.event_type == ORDER_REPLACE;
  assign order_named = order_cancel || order_replace;
  assign report_event = report_lane.kind == EVENT_REPORT && !report_lane.framing_error
      && !report_lane.bad_field;
  assign visit_event = report_lane.kind == EVENT_VISIT;
  assign access_event = report_lane.kind == EVENT_ACCESS
      && report_lane.access.table_id == TABLE_OPEN_ORDER;
  assign access_write = access_event && report_lane.access.write;
  assign place_equal = order_lane.account == report_lane.account
      && order_lane.instrument == report_lane.instrument;

  // ORDER FIRST
  // The order may change one way of the shared set. The report's accept outcome sees that change.
  logic [WAY_WIDTH-1:0] first_target;
  logic order_may_write;
  logic order_ahead;

  assign first_target = order_new ? order_free_way : order_way;
  assign order_may_write = order_new ? !order_hit && order_bits.valid != '1
                                     : order_named && order_hit && order_bits.place[order_way];
  assign order_ahead = !report_first && shared_set && order_may_write;

  assign report_hit_reject = report_event && report_hit && report_bits.place[report_way];
  // The key match holds only for a new order, so the new-order term of order_ahead is written out
  // here to keep the type decode off this path.
  assign insert_accept = !report_first && shared_set && insert_key_match && !order_hit
      && order_bits.valid != '1;
  assign cancel_accept = order_ahead && order_cancel && report_hit_reject
      && report_way == first_target;
  assign replace_accept = order_ahead && order_replace && report_hit_reject
      && report_way == first_target;
  assign report_hit_accept = insert_accept ? place_equal : report_hit_reject;

  // A cancel of the visit's first choice moves the accept outcome to its second. A new order of a
  // killed scope is markable itself when it lands below the first choice.
  logic cancels_choice;
  logic inserts_below;
  logic visit_insert_accept;

  assign cancels_choice = order_ahead && order_cancel && report_hit && report_way == first_target;
  assign inserts_below = order_ahead && order_new && order_killed
      && (!report_hit || first_target < report_way);
  assign visit_mark_reject = visit_event && report_hit;
  assign visit_second_accept = visit_event && cancels_choice;
  assign visit_insert_accept = visit_event && !cancels_choice && inserts_below;
  assign visit_mark_accept = visit_second_accept ? report_second_hit
                           : visit_insert_accept || visit_mark_reject;
  assign visit_way_accept = visit_second_accept ? report_second_way
                          : visit_insert_accept ? first_target : report_way;
  // A replace keeps its entry markable, so a visit may mark the way the order just changed.
  assign visit_order_accept = visit_event && order_ahead && !cancels_choice
      && visit_way_accept == first_target;
  assign access_order_accept = order_ahead && access_event
      && report_lane.access.way == first_target;

  // REPORT FIRST ON THE SAME ENTRY
  // The order's reservation then starts from the report's result.
  logic report_ahead;
  logic same_way;
  logic fill;
  logic carries_terms;

  assign report_ahead = report_first && shared_set;
  // A cancel moves no reservation, so only a replace takes over the report's starting point.
  assign same_way = report_ahead && report_hit_reject && order_named && order_hit
      && order_way == report_way;
  assign same_entry = same_way && order_replace;
  assign fill = report_lane.event_type == REPORT_PARTIAL_FILL
      || report_lane.event_type == REPORT_FULL_FILL;
  assign carries_terms = (report_lane.event_type == REPORT_ACK
      || report_lane.event_type == REPORT_REJECT) && report_lane.request == ORDER_REPLACE;

  // The report's effect on a shared entry, as far as the order's reservation needs it.
  logic [QUANTITY_WIDTH:0] leaves_less_fill;
  logic report_takes_all;
  logic [QUANTITY_WIDTH-1:0] report_leaves;
  logic report_closes;

  assign leaves_less_fill = {1'b0, order_entry.live.leaves} - {1'b0, report_lane.quantity};
  assign report_takes_all = leaves_less_fill[QUANTITY_WIDTH] || leaves_less_fill == '0;
  assign report_leaves = report_takes_all ? '0 : leaves_less_fill[QUANTITY_WIDTH-1:0];
  assign report_closes = (fill && report_takes_all && !order_entry.replace_pending)
      || (carries_terms && report_lane.quantity == '0)
      || report_lane.event_type == REPORT_CANCEL_ACK
      || report_lane.event_type == REPORT_UNSOLICITED
      || (report_lane.event_type == REPORT_REJECT && report_lane.request == ORDER_NEW);

  // ORDER RESERVATION
  // A register write first on the order's way replaces the entry the order names. The gate takes
  // such writes only while it rejects every order, so this keeps the figures exact and nothing
  // more.
  logic written_first;
  // verilator lint_off UNUSEDSIGNAL
  order_entry_t named_entry;  // live terms and side
  // verilator lint_on UNUSEDSIGNAL
  logic named_match;
  logic named_kept;
  logic [QUANTITY_WIDTH-1:0] live_leaves;
  logic [NOTIONAL_WIDTH-1:0] live_notional;
  logic [QUANTITY_WIDTH-1:0] quantity;
  logic [NOTIONAL_WIDTH-1:0] notional;
  logic quantity_up;
  logic notional_up;

  assign quantity = order_lane.quantity;
  assign notional = order_products.notional;

  assign written_first = report_ahead && access_write && (!order_hit || order_way == report_way);
  assign named_entry = written_first ? write_row : order_entry;
  assign named_match = written_first ? write_row_match && write_row_place
                                     : order_hit && order_bits.place[order_way];
  // The order keeps its own side and reserves nothing when the report ahead closes its entry,
  // because it then matches no entry.
  assign named_kept = named_match && !(same_way && report_closes);

  always_comb begin
    live_leaves   = named_entry.live.leaves;
    live_notional = named_entry.live.open_notional;
    if (same_entry && carries_terms) begin
      live_leaves   = report_lane.quantity;
      live_notional = report_products.live_notional;
    end else if (same_entry && fill) begin
      live_leaves = report_leaves;
      if (report_takes_all) live_notional = '0;
    end
  end

  // After a fill of the same entry the leaves are known but the notional is N - f x U.
  always_comb begin
    if (same_entry && fill) begin
      quantity_up = report_takes_all ? quantity != '0
          : {1'b0, quantity} + {1'b0, report_lane.quantity} > {1'b0, order_entry.live.leaves};
    end else begin
      quantity_up = quantity > live_leaves;
    end
    notional_up = notional > live_notional;
  end

  always_comb begin
    order_reservation = '0;
    order_reservation.sell = order_lane.side == SIDE_SELL;
    if (order_new) begin
      order_reservation.applies = 1'b1;
      order_reservation.quantity_after = quantity;
      order_reservation.quantity_increase = 1'b1;
      order_reservation.notional_base = notional;
      order_reservation.notional_increase = 1'b1;
    end else if (order_named && named_kept) begin
      order_reservation.sell = named_entry.side;
      order_reservation.applies = 1'b1;
      if (order_replace) begin
        order_reservation.quantity_before = live_leaves;
        order_reservation.quantity_after = quantity_up ? quantity : live_leaves;
        order_reservation.quantity_increase = quantity_up;
        order_reservation.notional_before = live_notional;
        if (same_entry && fill && !report_takes_all) begin
          order_reservation.notional_base = order_entry.live.open_notional;
          order_reservation.notional_release = 1'b1;
          order_reservation.notional_floored = 1'b1;
          order_reservation.notional_floor = notional;
        end else begin
          order_reservation.notional_base = notional_up ? notional : live_notional;
          order_reservation.notional_increase = notional_up;
        end
      end
    end
  end

  // REPORT POST-IMAGE AT ITS WAY
  logic report_covers;
  logic report_valid_after;
  logic report_match_after;
  logic report_place_after;
  logic report_cancel_after;
  logic report_replace_after;

  assign report_covers = report_ahead && (report_hit_reject || visit_mark_reject || access_event);

  always_comb begin
    report_valid_after   = report_bits.valid[report_way];
    report_match_after   = order_hit && order_way == report_way;
    report_place_after   = order_bits.place[report_way];
    report_cancel_after  = order_entry.cancel_pending;
    report_replace_after = order_entry.replace_pending;
    if (report_hit_reject) begin
      report_valid_after   = !report_flags_l2.close;
      report_cancel_after  = report_flags_l2.cancel_pending;
      report_replace_after = report_flags_l2.replace_pending;
    end else if (visit_mark_reject) begin
      report_cancel_after = 1'b1;
    end else if (access_write) begin
      report_valid_after   = write_row.valid;
      report_match_after   = write_row_match;
      report_place_after   = write_row_place;
      report_cancel_after  = write_row.cancel_pending;
      report_replace_after = write_row.replace_pending;
    end
    report_match_after = report_match_after && report_valid_after;
  end

  // ORDER AFTER THE REPORT
  logic [WAYS-1:0] valid_after;
  logic hit_after;
  logic [WAY_WIDTH-1:0] way_after;
  logic place_after;
  logic cancel_pending_after;
  logic replace_pending_after;
  logic [WAY_WIDTH-1:0] free_after;

  always_comb begin
    valid_after = order_bits.valid;
    hit_after   = order_hit;
    way_after   = order_way;
    if (report_covers) begin
      valid_after[report_way] = report_valid_after;
      if (report_way == order_way || !order_hit) begin
        hit_after = report_match_after;
        way_after = report_way;
      end
    end
    order_from_report = report_covers && way_after == report_way;
    place_after = order_from_report ? report_place_after : order_bits.place[way_after];
    cancel_pending_after = order_from_report ? report_cancel_after : order_entry.cancel_pending;
    replace_pending_after = order_from_report ? report_replace_after : order_entry.replace_pending;

    // The same pick as lowest_free_way, kept inline because abc mapped this module 30 to 47 ps
    // longer with either package function in its unit timing estimate.
    free_after = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!valid_after[way]) free_after = WAY_WIDTH'(way);
    end
  end

  // ORDER FLAGS
  logic matched;

  assign matched = hit_after && place_after;

  always_comb begin
    order_flags = '0;
    order_flags.duplicate = order_new && hit_after;
    order_flags.set_full = order_new && valid_after == '1;
    order_flags.unknown_order = order_named && !matched;
    order_flags.cancel_pending = order_named && matched && cancel_pending_after;
    order_flags.replace_pending = order_replace && matched && replace_pending_after;
  end

  assign order_target = order_new ? free_after : way_after;
  assign order_writes = order_new ? !hit_after && valid_after != '1 : order_named && matched;
  assign order_holds  = order_named && hit_after;

endmodule
