// Open-order table: ways, write history, round loop stages and write-back.
module erd_order_table
  import erd_pkg::*;
#(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2
) (
    input logic clk,
    input logic rst_n,

    // LANES
    // Lane records are read only for keys, types, terms and access fields.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w3,
    input lane_t ingress_all_order_w4,
    input lane_t ingress_all_report_w2,
    input lane_t ingress_all_report_w3,
    input lane_t ingress_all_report_w4,
    // verilator lint_on UNUSEDSIGNAL

    // INIT
    input logic                      regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    input order_products_t  mul_all_order_products_w4,
    input report_products_t mul_all_report_products_w4,

    // DECISION
    input logic eval_otable_accept_l4,

    // KILL
    input logic                kill_all_global_q,
    input logic [SESSIONS-1:0] kill_all_session_q,
    input logic [ACCOUNTS-1:0] kill_all_account_q,
    input logic                kill_otable_visit_generation_q,

    // Only the low bits that hold an open-order row are read.
    // verilator lint_off UNUSEDSIGNAL
    input logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,
    // verilator lint_on UNUSEDSIGNAL

    // DECIDE
    output order_flags_t otable_eval_flags_l3,

    // EXPOSURE
    output reservation_t otable_expo_order_reservation_l2,
    output reservation_t otable_expo_report_reject_l2,
    output reservation_t otable_expo_report_accept_l2,
    output logic         otable_expo_same_entry_l2,
    output release_t     otable_expo_release_l2,

    // WALKER
    output logic                                otable_kill_visit_valid_l5,
    output logic                                otable_kill_visit_mark_l5,
    output order_entry_t                        otable_kill_visit_entry_l5,
    output logic         [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    output logic                                otable_kill_rewalk_l5,

    // AUDIT
    output logic otable_audit_report_hit_l5,
    output logic otable_audit_overfill_l5,

    // REGISTER READS
    output logic                         otable_regs_read_valid_l5,
    output logic [ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_l5
);

  localparam int LANE_ORDER = 0;
  localparam int LANE_REPORT = 1;

  // PHASE
  // verilator lint_off UNUSEDSIGNAL
  logic [PHASE_WIDTH-1:0] phase_count;  // the one-hot copy is used
  // verilator lint_on UNUSEDSIGNAL
  logic [     PHASES-1:0] phase;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_q        (phase_count),
      .phase_one_hot_q(phase)
  );

  // LANE HELPERS
  // Each helper reads only the fields it names.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic uses_table(lane_t lane, logic report_lane);
    if (!report_lane) return lane.kind == EVENT_ORDER;
    return lane.kind == EVENT_REPORT || lane.kind == EVENT_VISIT
        || (lane.kind == EVENT_ACCESS && lane.access.table_id == TABLE_OPEN_ORDER);
  endfunction

  function automatic logic [OPEN_SET_WIDTH-1:0] lane_set(lane_t lane);
    if (lane.kind == EVENT_VISIT || lane.kind == EVENT_ACCESS) begin
      return lane.access.row[OPEN_SET_WIDTH-1:0];
    end
    return open_set_hash(lane.session[SESSION_INDEX_WIDTH-1:0], lane.client_order_id);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  lane_t [LANES-1:0] lane_w2;
  lane_t [LANES-1:0] lane_w3;
  lane_t [LANES-1:0] lane_w4;
  logic [LANES-1:0][OPEN_SET_WIDTH-1:0] set_w2;
  logic [LANES-1:0][OPEN_SET_WIDTH-1:0] set_w3;
  logic [LANES-1:0][OPEN_SET_WIDTH-1:0] set_w4;
  logic [LANES-1:0] uses_w2;

  assign lane_w2 = {ingress_all_report_w2, ingress_all_order_w2};
  assign lane_w3 = {ingress_all_report_w3, ingress_all_order_w3};
  assign lane_w4 = {ingress_all_report_w4, ingress_all_order_w4};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      set_w2[lane]  = lane_set(lane_w2[lane]);
      set_w3[lane]  = lane_set(lane_w3[lane]);
      set_w4[lane]  = lane_set(lane_w4[lane]);
      uses_w2[lane] = uses_table(lane_w2[lane], 1'(lane));
    end
  end

  // IMAGES OF THE LAST ROUND, written back at phases 2 and 3
  order_entry_t order_accept_q;
  logic order_reject_cancel_q;
  logic order_reject_replace_q;
  requested_terms_t order_reject_requested_q;
  logic [WAY_WIDTH-1:0] order_way_q;
  logic [OPEN_SET_WIDTH-1:0] order_set_q;
  order_entry_t [OUTCOMES-1:0] report_image_q;
  logic [OUTCOMES-1:0][WAY_WIDTH-1:0] report_way_q;
  logic [OPEN_SET_WIDTH-1:0] report_set_q;
  logic order_writes_image_q;
  logic [OUTCOMES-1:0] report_writes_q;
  logic report_first_q;
  logic shared_set_q;
  order_entry_t order_reject_image;

  always_comb begin
    order_reject_image = order_accept_q;
    order_reject_image.cancel_pending = order_reject_cancel_q;
    order_reject_image.replace_pending = order_reject_replace_q;
    order_reject_image.requested = order_reject_requested_q;
  end

  // WAY BANKS AND HISTORY
  order_entry_t [WAYS-1:0] bank_read_row;
  logic [LANES-1:0][WAYS-1:0] history_hit;
  logic [LANES-1:0][WAYS-1:0][ORDER_ENTRY_WIDTH-1:0] history_row;
  logic report_writes_now;
  logic report_outcome_l5;

  erd_table_banks #(
      .DEPTH    (OPEN_SETS),
      .WAYS_USED(WAYS),
      .WIDTH    (ORDER_ENTRY_WIDTH)
  ) u_banks (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase            (phase),
      .init_active      (regs_all_init_active_q),
      .init_row         (regs_all_init_row_q),
      .read_valid_w2    (uses_w2),
      .read_set_w2      (set_w2),
      .read_row         (bank_read_row),
      .lookup_set_w3    (set_w3),
      .history_hit      (history_hit),
      .history_row      (history_row),
      .order_image      (order_accept_q),
      .order_writes     (order_writes_image_q),
      .order_way        (order_way_q),
      .order_set        (order_set_q),
      .report_image     (report_image_q),
      .report_writes    (report_writes_q),
      .report_way       (report_way_q),
      .report_set       (report_set_q),
      .report_first     (report_first_q),
      .same_set         (shared_set_q),
      .decision_l4      (eval_otable_accept_l4),
      .report_writes_l4 (report_writes_now),
      .report_outcome_l5(report_outcome_l5)
  );

  // SET CAPTURE, round W+2
  // Read data is valid two cycles after its request, so each lane's ways are taken at phase 2 or 3.
  order_entry_t [LANES-1:0][WAYS-1:0] set_rows_q;

  always_ff @(posedge clk) begin
    if (phase[2] && uses_w2[LANE_ORDER]) set_rows_q[LANE_ORDER] <= bank_read_row;
    if (phase[3] && uses_w2[LANE_REPORT]) set_rows_q[LANE_REPORT] <= bank_read_row;
  end

  // L0 VIEWS OF THE ROUND IN FLIGHT
  way_bits_t [LANES-1:0] view_bits_q;
  logic [LANES-1:0] first_hit_q;
  logic [LANES-1:0][WAY_WIDTH-1:0] first_way_q;
  order_entry_t [LANES-1:0] first_entry_q;
  logic second_hit_q;
  logic [WAY_WIDTH-1:0] second_way_q;
  order_entry_t second_entry_q;
  logic [WAY_WIDTH-1:0] free_way_q;

  // REDUCE, phase 1 of round W+3
  // The visit choice leaves out the ways that round W+3 may still cover with an image, so its two
  // candidates are never both hidden by the bypass. A way left out that no image covers hides the
  // lowest markable entry at L0 instead, and the visit marks nothing.
  // A new order leaves out no way of its own. It writes a way that is free in this view, which is
  // never a candidate, or a way that the report ahead frees, which the report term leaves out. Its
  // L0 free way reads as way 0 in a full set, where the order writes nothing.
  logic order_named_w4;
  logic report_hit_w4;
  logic access_w4;
  logic [WAYS-1:0] round_ways;
  logic [WAYS-1:0] excluded;
  order_entry_t [LANES-1:0][WAYS-1:0] merged_rows;
  way_bits_t [LANES-1:0] reduce_bits;
  order_entry_t [LANES-1:0] reduce_first_entry;
  logic [LANES-1:0][WAY_WIDTH-1:0] reduce_first_way;
  order_entry_t [LANES-1:0] reduce_second_entry;
  logic [LANES-1:0][WAY_WIDTH-1:0] reduce_second_way;

  assign order_named_w4 = ingress_all_order_w4.kind == EVENT_ORDER
      && (ingress_all_order_w4.event_type == ORDER_CANCEL
          || ingress_all_order_w4.event_type == ORDER_REPLACE);
  assign report_hit_w4 = ingress_all_report_w4.kind == EVENT_REPORT
      && !ingress_all_report_w4.framing_error && !ingress_all_report_w4.bad_field
      && first_hit_q[LANE_REPORT] && view_bits_q[LANE_REPORT].place[first_way_q[LANE_REPORT]];
  assign access_w4 = ingress_all_report_w4.kind == EVENT_ACCESS
      && ingress_all_report_w4.access.table_id == TABLE_OPEN_ORDER;

  always_comb begin
    round_ways = '0;
    excluded   = '0;
    if (order_named_w4 && first_hit_q[LANE_ORDER]) round_ways[first_way_q[LANE_ORDER]] = 1'b1;
    if (set_w4[LANE_ORDER] == set_w3[LANE_REPORT]) excluded = round_ways;
    if ((report_hit_w4 || access_w4) && set_w4[LANE_REPORT] == set_w3[LANE_REPORT]) begin
      excluded[first_way_q[LANE_REPORT]] = 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_reduce
    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        merged_rows[lane][way] = history_hit[lane][way] ? history_row[lane][way]
                                                        : set_rows_q[lane][way];
      end
    end

    erd_order_reduce u_reduce (
        .session        (lane_w3[lane].session),
        .client_order_id(lane_w3[lane].client_order_id),
        .account        (lane_w3[lane].account),
        .instrument     (lane_w3[lane].instrument),
        .visit          (lane == LANE_REPORT && lane_w3[lane].kind == EVENT_VISIT),
        .access         (lane == LANE_REPORT && lane_w3[lane].kind == EVENT_ACCESS),
        .access_way     (lane_w3[lane].access.way),
        .rows           (merged_rows[lane]),
        .excluded       (lane == LANE_REPORT ? excluded : '0),
        .kill_global    (kill_all_global_q),
        .kill_session   (kill_all_session_q),
        .kill_account   (kill_all_account_q),
        .bits           (reduce_bits[lane]),
        .first_entry    (reduce_first_entry[lane]),
        .first_way      (reduce_first_way[lane]),
        .second_entry   (reduce_second_entry[lane]),
        .second_way     (reduce_second_way[lane])
    );
  end

  way_bits_t [LANES-1:0] early_bits_q;
  order_entry_t [LANES-1:0] early_first_entry_q;
  logic [LANES-1:0][WAY_WIDTH-1:0] early_first_way_q;
  order_entry_t early_second_entry_q;
  logic [WAY_WIDTH-1:0] early_second_way_q;

  always_ff @(posedge clk) begin
    if (phase[1]) begin
      early_bits_q         <= reduce_bits;
      early_first_entry_q  <= reduce_first_entry;
      early_first_way_q    <= reduce_first_way;
      early_second_entry_q <= reduce_second_entry[LANE_REPORT];
      early_second_way_q   <= reduce_second_way[LANE_REPORT];
    end
  end

  // RESOLVE, L0
  // The decision of round W+3 arrives in this cycle and picks its final images.
  image_bits_t [OUTCOMES-1:0][LANES-1:0] order_bypass_q;
  image_bits_t [OUTCOMES-1:0][LANES-1:0] report_bypass_q;
  logic order_later_q;
  logic decision;
  order_entry_t [1:0] image_entry;
  way_bits_t [LANES-1:0] resolve_bits;
  logic [LANES-1:0] resolve_first_hit;
  logic [LANES-1:0][WAY_WIDTH-1:0] resolve_first_way;
  order_entry_t [LANES-1:0] resolve_first_entry;
  logic [LANES-1:0] resolve_second_hit;
  logic [LANES-1:0][WAY_WIDTH-1:0] resolve_second_way;
  order_entry_t [LANES-1:0] resolve_second_entry;
  logic [LANES-1:0][WAY_WIDTH-1:0] resolve_free_way;

  assign decision = eval_otable_accept_l4;
  assign image_entry[0] = decision ? order_accept_q : order_reject_image;
  assign image_entry[1] = report_image_q[decision];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_resolve
    erd_order_resolve u_resolve (
        .visit             (lane == LANE_REPORT && lane_w4[lane].kind == EVENT_VISIT),
        .access            (lane == LANE_REPORT && lane_w4[lane].kind == EVENT_ACCESS),
        .access_way        (lane_w4[lane].access.way),
        .early_bits        (early_bits_q[lane]),
        .early_first_entry (early_first_entry_q[lane]),
        .early_first_way   (early_first_way_q[lane]),
        .early_second_entry(early_second_entry_q),
        .early_second_way  (early_second_way_q),
        .image_bits        ({report_bypass_q[decision][lane], order_bypass_q[decision][lane]}),
        .image_entry       (image_entry),
        .image_order_later (order_later_q),
        .bits              (resolve_bits[lane]),
        .first_hit         (resolve_first_hit[lane]),
        .first_way         (resolve_first_way[lane]),
        .first_entry       (resolve_first_entry[lane]),
        .second_hit        (resolve_second_hit[lane]),
        .second_way        (resolve_second_way[lane]),
        .second_entry      (resolve_second_entry[lane]),
        .free_way          (resolve_free_way[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (phase[0]) begin
      view_bits_q    <= resolve_bits;
      first_hit_q    <= resolve_first_hit;
      first_way_q    <= resolve_first_way;
      first_entry_q  <= resolve_first_entry;
      second_hit_q   <= resolve_second_hit[LANE_REPORT];
      second_way_q   <= resolve_second_way[LANE_REPORT];
      second_entry_q <= resolve_second_entry[LANE_REPORT];
      free_way_q     <= resolve_free_way[LANE_ORDER];
    end
  end

  // ROUND ORDER AND SHARING, L1 to L3
  // The lane compares of the round are taken from the W+3 records at the end of W+3, so the set
  // hash and key compares do not sit in front of insert_accept and the selects behind it. Both
  // records move only at the window end, so the terms match the W+4 records in every cycle.
  typedef struct packed {
    logic report_first;
    logic shared_set;
    logic insert_key_match;  // new order and a sound report of its key
  } round_terms_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic round_terms_t decode_round(lane_t order, lane_t report,
                                                logic [LANES-1:0][OPEN_SET_WIDTH-1:0] set);
    round_terms_t terms;
    terms.report_first =
        report_goes_first(order.kind, order.arrival_phase, report.kind, report.arrival_phase);
    terms.shared_set = set[LANE_ORDER] == set[LANE_REPORT];
    terms.insert_key_match = order.kind == EVENT_ORDER && order.event_type == ORDER_NEW
        && report.kind == EVENT_REPORT && !report.framing_error && !report.bad_field
        && order.session == report.session && order.session < SESSION_FIELD_WIDTH'(SESSIONS)
        && order.client_order_id == report.client_order_id;
    return terms;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  round_terms_t round_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= decode_round(LANE_IDLE, LANE_IDLE, '0);
    end else if (phase[3]) begin
      round_q <= decode_round(ingress_all_order_w3, ingress_all_report_w3, set_w3);
    end
  end

  logic report_first;
  logic shared_set;
  logic order_killed;
  order_entry_t write_row;
  logic write_row_match;
  logic write_row_place;

  assign report_first = round_q.report_first;
  assign shared_set = round_q.shared_set;
  assign order_killed = kill_all_global_q
      || (ingress_all_order_w4.session < SESSION_FIELD_WIDTH'(SESSIONS)
          && kill_all_session_q[ingress_all_order_w4.session[SESSION_INDEX_WIDTH-1:0]])
      || (ingress_all_order_w4.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
          && kill_all_account_q[ingress_all_order_w4.account[ACCOUNT_INDEX_WIDTH-1:0]]);
  assign write_row = regs_state_write_row_q[ORDER_ENTRY_WIDTH-1:0];
  assign write_row_match = write_row.valid
      && ingress_all_order_w4.session < SESSION_FIELD_WIDTH'(SESSIONS)
      && write_row.session == ingress_all_order_w4.session[SESSION_INDEX_WIDTH-1:0]
      && write_row.client_order_id == ingress_all_order_w4.client_order_id;
  assign write_row_place = write_row.account == ingress_all_order_w4.account
      && write_row.instrument == ingress_all_order_w4.instrument;

  // DROPPED VISITS
  // The walker flips its generation at the end of phase 1, and the first register that takes a
  // visit's effect loads at the end of phase 2 (the order flags), so the compare is in time. A
  // dropped visit goes to the round as an idle report lane.
  logic  visit_dropped;
  lane_t report_round_w4;

  assign visit_dropped = ingress_all_report_w4.kind == EVENT_VISIT
      && ingress_all_report_w4.visit_generation != kill_otable_visit_generation_q;

  always_comb begin
    report_round_w4 = ingress_all_report_w4;
    if (visit_dropped) report_round_w4.kind = EVENT_NONE;
  end

  // CROSS-LANE, L1 and L2
  logic report_hit_reject;
  logic report_hit_accept;
  logic insert_accept;
  logic cancel_accept;
  logic replace_accept;
  logic visit_mark_reject;
  logic visit_mark_accept;
  logic [WAY_WIDTH-1:0] visit_way_accept;
  logic visit_second_accept;
  logic visit_order_accept;
  logic access_order_accept;
  logic same_entry;
  reservation_t order_reservation;
  report_flags_t report_flags_reject;
  report_flags_t report_flags_accept;
  order_flags_t order_flags;
  logic order_writes;
  logic order_holds;
  logic [WAY_WIDTH-1:0] order_target;
  logic order_from_report;

  erd_order_apply u_apply (
      .order_lane         (ingress_all_order_w4),
      .report_lane        (report_round_w4),
      .order_products     (mul_all_order_products_w4),
      .report_products    (mul_all_report_products_w4),
      .report_first       (report_first),
      .shared_set         (shared_set),
      .insert_key_match   (round_q.insert_key_match),
      .order_bits         (view_bits_q[LANE_ORDER]),
      .order_hit          (first_hit_q[LANE_ORDER]),
      .order_way          (first_way_q[LANE_ORDER]),
      .order_entry        (first_entry_q[LANE_ORDER]),
      .order_free_way     (free_way_q),
      .report_bits        (view_bits_q[LANE_REPORT]),
      .report_hit         (first_hit_q[LANE_REPORT]),
      .report_way         (first_way_q[LANE_REPORT]),
      .report_second_hit  (second_hit_q),
      .report_second_way  (second_way_q),
      .order_killed       (order_killed),
      .report_hit_reject  (report_hit_reject),
      .report_hit_accept  (report_hit_accept),
      .insert_accept      (insert_accept),
      .cancel_accept      (cancel_accept),
      .replace_accept     (replace_accept),
      .visit_mark_reject  (visit_mark_reject),
      .visit_mark_accept  (visit_mark_accept),
      .visit_way_accept   (visit_way_accept),
      .visit_second_accept(visit_second_accept),
      .visit_order_accept (visit_order_accept),
      .access_order_accept(access_order_accept),
      .same_entry         (same_entry),
      .order_reservation  (order_reservation),
      .report_flags_l2    (report_flags_reject),
      .write_row          (write_row),
      .write_row_match    (write_row_match),
      .write_row_place    (write_row_place),
      .order_flags        (order_flags),
      .order_writes       (order_writes),
      .order_holds        (order_holds),
      .order_target       (order_target),
      .order_from_report  (order_from_report)
  );

  // REPORT EFFECTS
  live_terms_t report_live;
  logic report_live_release;
  logic [NOTIONAL_WIDTH-1:0] report_live_notional;

  erd_report_proc u_report_proc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .phase                     (phase),
      .ingress_all_report_w3     (ingress_all_report_w3),
      .ingress_all_report_w4     (ingress_all_report_w4),
      .ingress_all_order_w4      (ingress_all_order_w4),
      .mul_all_report_products_w4(mul_all_report_products_w4),
      .mul_all_order_products_w4 (mul_all_order_products_w4),
      .entry_l1                  (first_entry_q[LANE_REPORT]),
      .hit_reject_l1             (report_hit_reject),
      .hit_accept_l1             (report_hit_accept),
      .insert_accept_l1          (insert_accept),
      .cancel_accept_l1          (cancel_accept),
      .replace_accept_l1         (replace_accept),
      .flags_reject_l2           (report_flags_reject),
      .flags_accept_l2           (report_flags_accept),
      .live_l2                   (report_live),
      .live_release_l2           (report_live_release),
      .reservation_reject_l2     (otable_expo_report_reject_l2),
      .reservation_accept_l2     (otable_expo_report_accept_l2),
      .release_l2                (otable_expo_release_l2),
      .live_notional_l3          (report_live_notional)
  );

  always_ff @(posedge clk) begin
    if (phase[1]) begin
      otable_expo_order_reservation_l2 <= order_reservation;
      otable_expo_same_entry_l2        <= same_entry;
    end
  end

  // ORDER FLAGS AND TARGET, L2
  logic order_writes_q;
  logic order_holds_q;
  logic [WAY_WIDTH-1:0] order_target_q;
  logic order_from_report_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otable_eval_flags_l3 <= '0;
    end else if (phase[2]) begin
      otable_eval_flags_l3 <= order_flags;
    end
  end

  always_ff @(posedge clk) begin
    if (phase[2]) begin
      order_writes_q      <= order_writes;
      order_holds_q       <= order_holds;
      order_target_q      <= order_target;
      order_from_report_q <= order_from_report;
    end
  end

  // IMAGES, L3
  // Checkpointed recovery (High-Performance Superscalar CPU: Microarchitecture Analysis and Design,
  // section 4.6): both outcomes of the round's order are registered with its decision, and the
  // decision picks one where each is used.
  order_entry_t image_order_accept;
  // verilator lint_off UNUSEDSIGNAL
  order_entry_t image_order_reject;  // only the fields the order changes are kept
  // verilator lint_on UNUSEDSIGNAL
  order_entry_t [OUTCOMES-1:0] image_report_entry;
  logic [OUTCOMES-1:0][WAY_WIDTH-1:0] image_report_way;
  logic [OUTCOMES-1:0] image_report_writes;
  image_bits_t [OUTCOMES-1:0][LANES-1:0] image_order_bypass;
  image_bits_t [OUTCOMES-1:0][LANES-1:0] image_report_bypass;

  erd_order_images u_images (
      .order_lane          (ingress_all_order_w4),
      .report_lane         (report_round_w4),
      .order_products      (mul_all_order_products_w4),
      .order_set           (set_w4[LANE_ORDER]),
      .report_set          (set_w4[LANE_REPORT]),
      .order_entry         (first_entry_q[LANE_ORDER]),
      .order_writes        (order_writes_q),
      .order_holds         (order_holds_q),
      .order_target        (order_target_q),
      .order_from_report   (order_from_report_q),
      .report_entry        (first_entry_q[LANE_REPORT]),
      .report_second_entry (second_entry_q),
      .report_way          (first_way_q[LANE_REPORT]),
      .insert_accept       (insert_accept),
      .replace_accept      (replace_accept),
      .visit_mark_reject   (visit_mark_reject),
      .visit_mark_accept   (visit_mark_accept),
      .visit_way_accept    (visit_way_accept),
      .visit_second_accept (visit_second_accept),
      .visit_order_accept  (visit_order_accept),
      .access_order_accept (access_order_accept),
      .write_row           (write_row),
      .report_flags        ({report_flags_accept, report_flags_reject}),
      .report_live         (report_live),
      .report_live_release (report_live_release),
      .report_live_notional(report_live_notional),
      .next_lane           (lane_w3),
      .next_set            (set_w3),
      .kill_global         (kill_all_global_q),
      .kill_session        (kill_all_session_q),
      .kill_account        (kill_all_account_q),
      .order_accept_entry  (image_order_accept),
      .order_reject_entry  (image_order_reject),
      .report_image_entry  (image_report_entry),
      .report_image_way    (image_report_way),
      .report_image_writes (image_report_writes),
      .order_bypass        (image_order_bypass),
      .report_bypass       (image_report_bypass)
  );

  // MARKABLE WAYS LEFT, L3
  // The visit's view of its set, with the order's image at its way when it shares the set and the
  // visit's marked image at its own way, for each outcome of the order.
  logic [OUTCOMES-1:0][WAYS-1:0] visit_left;
  logic [OUTCOMES-1:0][WAYS-1:0] visit_left_q;
  logic [OUTCOMES-1:0] order_image_covers;

  assign order_image_covers = {order_writes_q, order_holds_q};

  always_comb begin
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      visit_left[outcome] = view_bits_q[LANE_REPORT].markable;
      if (shared_set && order_image_covers[outcome]) begin
        visit_left[outcome][order_target_q] = image_order_bypass[outcome][LANE_REPORT].markable;
      end
      if (image_report_writes[outcome]) visit_left[outcome][image_report_way[outcome]] = 1'b0;
      if (report_round_w4.kind != EVENT_VISIT) visit_left[outcome] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (phase[3]) visit_left_q <= visit_left;
  end

  // ROUND RECORD, L3
  logic visit_q;
  logic report_q;
  logic access_read_q;

  always_ff @(posedge clk) begin
    if (phase[3]) begin
      order_accept_q           <= image_order_accept;
      order_reject_cancel_q    <= image_order_reject.cancel_pending;
      order_reject_replace_q   <= image_order_reject.replace_pending;
      order_reject_requested_q <= image_order_reject.requested;
      order_way_q              <= order_target_q;
      order_set_q              <= set_w4[LANE_ORDER];
      report_image_q           <= image_report_entry;
      report_way_q             <= image_report_way;
      report_set_q             <= set_w4[LANE_REPORT];
      order_bypass_q           <= image_order_bypass;
      report_bypass_q          <= image_report_bypass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_writes_image_q <= 1'b0;
      report_writes_q      <= '0;
      report_first_q       <= 1'b0;
      shared_set_q         <= 1'b0;
      order_later_q        <= 1'b0;
      visit_q              <= 1'b0;
      report_q             <= 1'b0;
      access_read_q        <= 1'b0;
    end else if (phase[3]) begin
      order_writes_image_q <= order_writes_q;
      report_writes_q      <= image_report_writes;
      report_first_q       <= report_first;
      shared_set_q         <= shared_set;
      order_later_q        <= ingress_all_order_w4.kind == EVENT_ORDER && report_first;
      visit_q              <= ingress_all_report_w4.kind == EVENT_VISIT;
      report_q             <= ingress_all_report_w4.kind == EVENT_REPORT;
      access_read_q        <= access_w4 && !ingress_all_report_w4.access.write;
    end
  end

  // RESULTS, L5
  // verilator lint_off UNUSEDSIGNAL
  report_flags_t report_flags_now;  // rewalk, overfill and hit are reported
  order_entry_t marked_entry;  // keys and side go to the walker
  // verilator lint_on UNUSEDSIGNAL
  logic [SESSION_INDEX_WIDTH-1:0] marked_session_q;
  logic [COID_WIDTH-1:0] marked_client_order_id_q;
  logic [ACCOUNT_FIELD_WIDTH-1:0] marked_account_q;
  logic [INSTRUMENT_FIELD_WIDTH-1:0] marked_instrument_q;
  logic marked_side_q;

  assign report_flags_now = decision ? report_flags_accept : report_flags_reject;
  assign marked_entry = report_image_q[decision];

  logic [VISIT_LEFT_WIDTH-1:0] left_count;

  always_comb begin
    left_count = '0;
    for (int way = 0; way < WAYS; way++) begin
      left_count = left_count + VISIT_LEFT_WIDTH'(visit_left_q[decision][way]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otable_kill_visit_valid_l5 <= 1'b0;
      otable_kill_visit_mark_l5  <= 1'b0;
      otable_kill_visit_left_l5  <= '0;
      otable_kill_rewalk_l5      <= 1'b0;
      otable_audit_report_hit_l5 <= 1'b0;
      otable_audit_overfill_l5   <= 1'b0;
    end else if (phase[0]) begin
      otable_kill_visit_valid_l5 <= visit_q;
      otable_kill_visit_mark_l5  <= visit_q && report_writes_now;
      otable_kill_visit_left_l5  <= visit_q ? left_count : '0;
      otable_kill_rewalk_l5      <= report_q && report_flags_now.rewalk;
      otable_audit_report_hit_l5 <= report_q && report_flags_now.hit;
      otable_audit_overfill_l5   <= report_q && report_flags_now.overfill;
    end
  end

  always_ff @(posedge clk) begin
    if (phase[0]) begin
      marked_session_q         <= marked_entry.session;
      marked_client_order_id_q <= marked_entry.client_order_id;
      marked_account_q         <= marked_entry.account;
      marked_instrument_q      <= marked_entry.instrument;
      marked_side_q            <= marked_entry.side;
    end
  end

  always_comb begin
    otable_kill_visit_entry_l5                  = '0;
    otable_kill_visit_entry_l5.valid            = 1'b1;
    otable_kill_visit_entry_l5.cancel_pending   = 1'b1;
    otable_kill_visit_entry_l5.cancel_requested = 1'b1;
    otable_kill_visit_entry_l5.session          = marked_session_q;
    otable_kill_visit_entry_l5.client_order_id  = marked_client_order_id_q;
    otable_kill_visit_entry_l5.account          = marked_account_q;
    otable_kill_visit_entry_l5.instrument       = marked_instrument_q;
    otable_kill_visit_entry_l5.side             = marked_side_q;
  end

  // The read row is taken from the image registers, which hold until the end of L3 of the next
  // round. The valid is a single pulse at L5.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) otable_regs_read_valid_l5 <= 1'b0;
    else otable_regs_read_valid_l5 <= phase[0] && access_read_q;
  end

  assign otable_regs_read_row_l5 = report_image_q[report_outcome_l5];

endmodule
