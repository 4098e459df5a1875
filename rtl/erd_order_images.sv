// Accept and reject images of a round's open-order writes, and how they cover the next events.
module erd_order_images
  import erd_pkg::*;
#(
    localparam int OUTCOMES = 2,  // reject, accept of the round's order
    localparam int LANES = 2  // order, report of the next round
) (
    // ROUND
    // verilator lint_off UNUSEDSIGNAL
    input lane_t                                order_lane,
    input lane_t                                report_lane,
    input order_products_t                      order_products,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [OPEN_SET_WIDTH-1:0] order_set,
    input logic            [OPEN_SET_WIDTH-1:0] report_set,

    // ORDER LANE
    input order_entry_t                 order_entry,
    input logic                         order_writes,
    input logic                         order_holds,
    input logic         [WAY_WIDTH-1:0] order_target,
    input logic                         order_from_report,

    // REPORT LANE
    input order_entry_t                 report_entry,
    input order_entry_t                 report_second_entry,
    input logic         [WAY_WIDTH-1:0] report_way,
    input logic                         insert_accept,
    input logic                         replace_accept,
    input logic                         visit_mark_reject,
    input logic                         visit_mark_accept,
    input logic         [WAY_WIDTH-1:0] visit_way_accept,
    input logic                         visit_second_accept,
    input logic                         visit_order_accept,
    input logic                         access_order_accept,
    input order_entry_t                 write_row,

    // REPORT EFFECTS
    input report_flags_t [      OUTCOMES-1:0] report_flags,
    input live_terms_t                        report_live,
    input logic                               report_live_release,
    input logic          [NOTIONAL_WIDTH-1:0] report_live_notional,

    // NEXT ROUND
    // verilator lint_off UNUSEDSIGNAL
    input lane_t [LANES-1:0] next_lane,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LANES-1:0][OPEN_SET_WIDTH-1:0] next_set,
    input logic kill_global,
    input logic [SESSIONS-1:0] kill_session,
    input logic [ACCOUNTS-1:0] kill_account,

    // IMAGES
    output order_entry_t                               order_accept_entry,
    output order_entry_t                               order_reject_entry,
    output order_entry_t [OUTCOMES-1:0]                report_image_entry,
    output logic         [OUTCOMES-1:0][WAY_WIDTH-1:0] report_image_way,
    output logic         [OUTCOMES-1:0]                report_image_writes,

    // BYPASS BITS for the next round, per outcome and next lane
    output image_bits_t [OUTCOMES-1:0][LANES-1:0] order_bypass,
    output image_bits_t [OUTCOMES-1:0][LANES-1:0] report_bypass
);

  localparam int REJECT = 0;
  localparam int ACCEPT = 1;

  // EVENT KINDS
  logic order_new;
  logic order_cancel;
  logic order_replace;
  logic report_event;
  logic visit_event;
  logic access_event;
  logic access_write;

  assign order_new = order_lane.kind == EVENT_ORDER && order_lane.event_type == ORDER_NEW;
  assign order_cancel = order_lane.kind == EVENT_ORDER && order_lane.event_type == ORDER_CANCEL;
  assign order_replace = order_lane.kind == EVENT_ORDER && order_lane.event_type == ORDER_REPLACE;
  assign report_event = report_lane.kind == EVENT_REPORT;
  assign visit_event = report_lane.kind == EVENT_VISIT;
  assign access_event = report_lane.kind == EVENT_ACCESS
      && report_lane.access.table_id == TABLE_OPEN_ORDER;
  assign access_write = access_event && report_lane.access.write;

  logic [OUTCOMES-1:0] report_image_covers;

  // INSERTED ENTRY
  order_entry_t inserted;

  always_comb begin
    inserted = '0;
    inserted.valid = 1'b1;
    inserted.session = order_lane.session[SESSION_INDEX_WIDTH-1:0];
    inserted.client_order_id = order_lane.client_order_id;
    inserted.account = order_lane.account;
    inserted.instrument = order_lane.instrument;
    inserted.side = order_lane.side == SIDE_SELL;
    inserted.live.price = order_lane.price;
    inserted.live.leaves = order_lane.quantity;
    inserted.live.unit_notional = order_products.unit_notional;
    inserted.live.open_notional = order_products.notional;
  end

  // REPORT IMAGE, one outcome
  // verilator lint_off UNUSEDSIGNAL
  function automatic order_entry_t reported(input order_entry_t entry, input report_flags_t flags,
                                            input logic add_replace);
    order_entry_t result;
    result = entry;
    result.acknowledged = flags.acknowledged;
    result.replace_pending = flags.replace_pending;
    result.cancel_pending = flags.cancel_pending;
    result.cancel_requested = flags.cancel_requested;
    result.live = report_live;
    if (report_live_release) result.live.open_notional = report_live_notional;
    if (add_replace) begin
      result.requested.leaves = order_lane.quantity;
      result.requested.open_notional = order_products.notional;
    end
    if (!result.replace_pending) result.requested = '0;
    if (flags.close) result = '0;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic order_entry_t marked(input order_entry_t entry);
    order_entry_t result;
    result = entry;
    result.cancel_requested = 1'b1;
    result.cancel_pending = 1'b1;
    return result;
  endfunction

  // ORDER IMAGES
  // The entry before the order is the report's image when the report came first on that way.
  order_entry_t order_before;

  always_comb begin
    order_before = order_from_report ? report_image_entry[REJECT] : order_entry;
    order_reject_entry = order_before;
    order_accept_entry = order_before;
    if (order_new) begin
      order_accept_entry = inserted;
    end else if (order_cancel) begin
      order_accept_entry.cancel_pending = 1'b1;
    end else if (order_replace) begin
      order_accept_entry.replace_pending = 1'b1;
      order_accept_entry.requested.leaves = order_lane.quantity;
      order_accept_entry.requested.open_notional = order_products.notional;
    end
  end

  // REPORT IMAGES
  // The reject outcome never depends on the order. The order's accept image is built from the
  // lane directly for a new order, so the report side does not wait on the order side.
  order_entry_t order_image_for_report;

  always_comb begin
    order_image_for_report = order_entry;
    if (order_new) begin
      order_image_for_report = inserted;
    end else if (order_cancel) begin
      order_image_for_report.cancel_pending = 1'b1;
    end else if (order_replace) begin
      order_image_for_report.replace_pending = 1'b1;
      order_image_for_report.requested.leaves = order_lane.quantity;
      order_image_for_report.requested.open_notional = order_products.notional;
    end
  end

  // ACCEPT CANDIDATES
  // The round's decisions reach this module late, so the report's accept image and its bypass bits
  // are built for every decision in parallel and the decisions select among them last.
  localparam int CANDIDATES = 4;
  localparam int UNDECIDED = 0;  // no decision moves the image
  localparam int INSERTED = 1;  // the new order's entry under the report
  localparam int SECOND = 2;  // the visit's second way
  localparam int ORDER_IMAGE = 3;  // the order's image under a visit or access

  order_entry_t [CANDIDATES-1:0] accept_candidate;
  logic take_inserted;
  logic take_second;
  logic take_order_image;

  always_comb begin
    accept_candidate[UNDECIDED] = '0;
    if (report_event) begin
      accept_candidate[UNDECIDED] = reported(report_entry, report_flags[ACCEPT], replace_accept);
    end else if (visit_event) begin
      accept_candidate[UNDECIDED] = marked(report_entry);
    end else if (access_event) begin
      accept_candidate[UNDECIDED] = access_write ? write_row : report_entry;
    end
    accept_candidate[INSERTED] = reported(inserted, report_flags[ACCEPT], replace_accept);
    accept_candidate[SECOND] = marked(report_second_entry);
    accept_candidate[ORDER_IMAGE] = visit_event ? marked(order_image_for_report) :
        order_image_for_report;
  end

  assign take_inserted = report_event && insert_accept;
  assign take_second = visit_event && visit_second_accept;
  assign take_order_image = (visit_event && !visit_second_accept && visit_order_accept)
      || (access_event && !access_write && access_order_accept);

  always_comb begin
    report_image_entry = '0;
    report_image_way = '0;
    report_image_writes = '0;
    report_image_covers = '0;
    if (report_event) begin
      report_image_entry[REJECT] = reported(report_entry, report_flags[REJECT], 1'b0);
      report_image_way[REJECT]   = report_way;
      report_image_way[ACCEPT]   = insert_accept ? order_target : report_way;
      for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
        report_image_writes[outcome] = report_flags[outcome].hit;
        report_image_covers[outcome] = report_flags[outcome].hit;
      end
    end else if (visit_event) begin
      report_image_entry[REJECT] = marked(report_entry);
      report_image_way[REJECT] = report_way;
      report_image_way[ACCEPT] = visit_way_accept;
      report_image_writes = {visit_mark_accept, visit_mark_reject};
      report_image_covers = {visit_mark_accept, visit_mark_reject};
    end else if (access_event) begin
      report_image_entry[REJECT] = access_write ? write_row : report_entry;
      report_image_way = {2{report_lane.access.way}};
      report_image_writes = {2{access_write}};
      report_image_covers = '1;
    end

    if (take_order_image) report_image_entry[ACCEPT] = accept_candidate[ORDER_IMAGE];
    else if (take_second) report_image_entry[ACCEPT] = accept_candidate[SECOND];
    else if (take_inserted) report_image_entry[ACCEPT] = accept_candidate[INSERTED];
    else report_image_entry[ACCEPT] = accept_candidate[UNDECIDED];
  end

  // BYPASS BITS
  // The functions read only keys, flags and the lane's key fields.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic killed(input order_entry_t entry);
    return kill_global || kill_session[entry.session]
        || (entry.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
            && kill_account[entry.account[ACCOUNT_INDEX_WIDTH-1:0]]);
  endfunction

  function automatic image_bits_t covering(input order_entry_t entry, input logic covers,
                                           input logic [WAY_WIDTH-1:0] way, input lane_t lane,
                                           input logic same_set, input logic entry_killed);
    image_bits_t bits;
    bits.covers = covers && same_set;
    bits.way = way;
    bits.valid = entry.valid;
    bits.match = entry.valid && lane.session < SESSION_FIELD_WIDTH'(SESSIONS)
        && entry.session == lane.session[SESSION_INDEX_WIDTH-1:0]
        && entry.client_order_id == lane.client_order_id;
    bits.place = entry.account == lane.account && entry.instrument == lane.instrument;
    bits.markable = entry.valid && !entry.cancel_requested && !entry.cancel_pending && entry_killed;
    return bits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [CANDIDATES-1:0] accept_killed;
  logic order_accept_killed;
  logic order_reject_killed;
  logic report_reject_killed;
  image_bits_t [CANDIDATES-1:0][LANES-1:0] accept_bits;

  assign order_accept_killed  = killed(order_accept_entry);
  assign order_reject_killed  = killed(order_reject_entry);
  assign report_reject_killed = killed(report_image_entry[REJECT]);

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      accept_killed[candidate] = killed(accept_candidate[candidate]);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      order_bypass[ACCEPT][lane] = covering(
        order_accept_entry,
        order_writes,
        order_target,
        next_lane[lane],
        order_set == next_set[lane],
        order_accept_killed
      );
      order_bypass[REJECT][lane] = covering(
        order_reject_entry,
        order_holds,
        order_target,
        next_lane[lane],
        order_set == next_set[lane],
        order_reject_killed
      );
      report_bypass[REJECT][lane] = covering(
        report_image_entry[REJECT],
        report_image_covers[REJECT],
        report_image_way[REJECT],
        next_lane[lane],
        report_set == next_set[lane],
        report_reject_killed
      );

      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        accept_bits[candidate][lane] = covering(
          accept_candidate[candidate],
          report_image_covers[ACCEPT],
          report_image_way[ACCEPT],
          next_lane[lane],
          report_set == next_set[lane],
          accept_killed[candidate]
        );
      end

      if (take_order_image) report_bypass[ACCEPT][lane] = accept_bits[ORDER_IMAGE][lane];
      else if (take_second) report_bypass[ACCEPT][lane] = accept_bits[SECOND][lane];
      else if (take_inserted) report_bypass[ACCEPT][lane] = accept_bits[INSERTED][lane];
      else report_bypass[ACCEPT][lane] = accept_bits[UNDECIDED][lane];
    end
  end

endmodule
