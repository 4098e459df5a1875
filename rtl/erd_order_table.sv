// Open-order ways with their write history, set reduction and write-back.
module erd_order_table
  import erd_pkg::*;
#(
    localparam int SLOT_WIDTH = $clog2(HISTORY_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE AND LANES
    input logic  [PHASE_WIDTH-1:0] ingress_all_phase_q,
    input lane_t                   ingress_all_order_w2,
    input lane_t                   ingress_all_order_w3,
    input lane_t                   ingress_all_order_w4,
    input lane_t                   ingress_all_report_w2,
    input lane_t                   ingress_all_report_w3,
    input lane_t                   ingress_all_report_w4,

    // INIT
    input logic                      regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    input order_products_t mul_all_order_products_w4,

    // APPLY SUB-SLOT
    input logic  eval_all_apply_valid_a0,
    input logic  eval_all_apply_report_a0,
    input lane_t eval_all_apply_event_a0,
    input logic  eval_all_apply_valid_a1,
    input logic  eval_all_apply_report_a1,
    input logic  eval_all_apply_accept_a1,

    // KILL
    input logic                kill_all_global_q,
    input logic [SESSIONS-1:0] kill_all_session_q,
    input logic [ACCOUNTS-1:0] kill_all_account_q,

    // Only the low bits that hold an open-order row are read.
    // verilator lint_off UNUSEDSIGNAL
    input logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,
    // verilator lint_on UNUSEDSIGNAL

    // REPORT PROCESSOR
    input  report_effect_t report_otable_effect_a0,
    output logic           otable_report_hit_a0,
    output order_entry_t   otable_report_entry_a0,

    // EXPOSURE
    output logic         otable_expo_hit_a0,
    output order_entry_t otable_expo_old_entry_a0,
    output order_entry_t otable_expo_new_entry_a0,

    output order_flags_t otable_eval_flags_a1,

    // WALKER
    output logic         otable_kill_visit_done_a1,
    output logic         otable_kill_visit_mark_a1,
    output order_entry_t otable_kill_visit_entry_a1,
    output logic         otable_kill_rewalk_a1,

    // AUDIT
    output logic otable_audit_report_hit_a1,
    output logic otable_audit_overfill_a1,

    // REGISTER READS
    output logic                         otable_regs_read_valid_a1,
    output logic [ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_a1
);

  // PHASES
  logic phase_order_read;
  logic phase_report_read;
  logic phase_order_write;
  logic phase_report_write;

  assign phase_order_read   = ingress_all_phase_q == PHASE_ORDER_READ;
  assign phase_report_read  = ingress_all_phase_q == PHASE_REPORT_READ;
  assign phase_order_write  = ingress_all_phase_q == PHASE_ORDER_WRITE;
  assign phase_report_write = ingress_all_phase_q == PHASE_REPORT_WRITE;

  // LANE HELPERS
  // Each helper reads only the fields it names.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic order_uses_table(lane_t lane);
    return lane.kind == EVENT_ORDER;
  endfunction

  function automatic logic report_uses_table(lane_t lane);
    return lane.kind == EVENT_REPORT || lane.kind == EVENT_VISIT
        || (lane.kind == EVENT_ACCESS && lane.access.table_id == TABLE_OPEN_ORDER);
  endfunction

  // Same rule as the apply scheduler: earlier arrival first, the report lane on a tie.
  function automatic logic report_goes_first(lane_t order_lane, lane_t report_lane);
    return report_lane.kind != EVENT_NONE
        && (order_lane.kind == EVENT_NONE || report_lane.arrival_phase <= order_lane.arrival_phase);
  endfunction

  function automatic logic [OPEN_SET_WIDTH-1:0] lane_set(lane_t lane);
    if (lane.kind == EVENT_VISIT || lane.kind == EVENT_ACCESS) begin
      return lane.access.row[OPEN_SET_WIDTH-1:0];
    end
    return open_set_hash(lane.session[SESSION_INDEX_WIDTH-1:0], lane.client_order_id);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // SET INDICES
  logic [OPEN_SET_WIDTH-1:0] order_set_w3_q;
  logic [OPEN_SET_WIDTH-1:0] report_set_w3_q;
  logic [OPEN_SET_WIDTH-1:0] order_set_w4_q;
  logic [OPEN_SET_WIDTH-1:0] report_set_w4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_set_w3_q  <= '0;
      report_set_w3_q <= '0;
      order_set_w4_q  <= '0;
      report_set_w4_q <= '0;
    end else if (phase_report_write) begin
      order_set_w3_q  <= lane_set(ingress_all_order_w2);
      report_set_w3_q <= lane_set(ingress_all_report_w2);
      order_set_w4_q  <= order_set_w3_q;
      report_set_w4_q <= report_set_w3_q;
    end
  end

  // SUB-SLOT OWNERS
  logic report_first_w3;
  logic report_first_w4;
  logic order_uses_w3;
  logic report_uses_w3;
  logic report_second_w3;

  assign report_first_w3 = report_goes_first(ingress_all_order_w3, ingress_all_report_w3);
  assign report_first_w4 = report_goes_first(ingress_all_order_w4, ingress_all_report_w4);
  assign order_uses_w3 = order_uses_table(ingress_all_order_w3);
  assign report_uses_w3 = report_uses_table(ingress_all_report_w3);
  assign report_second_w3 = report_uses_w3 && !report_first_w3;

  // RECORD VIEWS
  // Each view is read only for the fields its step needs.
  // verilator lint_off UNUSEDSIGNAL
  order_image_t order_write;  // order-lane write of the previous window
  order_image_t image_a1;  // image of the sub-slot in its a1 cycle
  lane_t reduce_lane;  // event being reduced
  order_image_t reduce_final;  // applied image of the sub-slot before
  order_image_t reduce_flight;  // report-lane image still in a1
  order_image_t bypass_image;  // a0 bypass
  // verilator lint_on UNUSEDSIGNAL

  // IMAGES OF THE TWO SUB-SLOTS
  // Loaded with the accept image at the end of a0, marked valid at the end of a1 once applied.
  order_image_t image_a_q;
  order_image_t image_b_q;
  order_image_t write_q;

  // WAY BANKS
  logic [WAYS-1:0] bank_enable;
  logic bank_write;
  logic [OPEN_SET_WIDTH-1:0] bank_address;
  order_entry_t bank_write_row;
  order_entry_t [WAYS-1:0] bank_read_row;
  logic order_write_valid;
  logic report_write_valid;
  logic write_superseded;
  logic init_write;

  for (genvar way = 0; way < WAYS; way++) begin : g_bank
    erd_sram_sp #(
        .DEPTH(OPEN_SETS),
        .WIDTH(ORDER_ENTRY_WIDTH)
    ) u_bank (
        .clk           (clk),
        .ram_enable    (bank_enable[way]),
        .ram_write     (bank_write),
        .ram_address   (bank_address),
        .ram_write_data(bank_write_row),
        .ram_read_data (bank_read_row[way])
    );
  end

  // Init rows at or above the table depth are skipped.
  assign init_write = regs_all_init_active_q && regs_all_init_row_q < INIT_ROW_WIDTH'(OPEN_SETS);

  // The sub-slot B image of the previous window stays in place for the order-lane write.
  assign order_write = write_q.valid && !write_q.report_lane ? write_q : image_b_q;
  assign order_write_valid = phase_order_write && order_write.valid && !order_write.report_lane;
  assign report_write_valid = phase_report_write && write_q.valid && write_q.report_lane;

  always_comb begin
    bank_enable = '0;
    bank_write = 1'b0;
    bank_address = '0;
    bank_write_row = '0;
    if (init_write) begin
      bank_enable  = '1;
      bank_write   = 1'b1;
      bank_address = regs_all_init_row_q[OPEN_SET_WIDTH-1:0];
    end else if (phase_order_read) begin
      bank_enable  = {WAYS{order_uses_w3}};
      bank_address = order_set_w3_q;
    end else if (phase_report_read) begin
      bank_enable  = {WAYS{report_uses_w3}};
      bank_address = report_set_w3_q;
    end else if (order_write_valid || report_write_valid) begin
      bank_write = 1'b1;
      bank_address = phase_order_write ? order_write.set : write_q.set;
      bank_write_row = phase_order_write ? order_write.row : write_q.row;
      for (int way = 0; way < WAYS; way++) begin
        bank_enable[way] = !write_superseded
            && (phase_order_write ? order_write.way : write_q.way) == WAY_WIDTH'(way);
      end
    end
  end

  // SET CAPTURE
  // Order-lane rows are on the bank outputs for one cycle only. Report-lane rows are captured
  // only for sub-slot B, because the next order-lane read replaces them before B reduces.
  order_entry_t [WAYS-1:0] set_rows_q;
  logic set_rows_load;

  assign set_rows_load = (phase_report_read && order_uses_w3)
      || (phase_report_write && report_second_w3);

  always_ff @(posedge clk) begin
    if (set_rows_load) set_rows_q <= bank_read_row;
  end

  // WRITE HISTORY
  logic history_push;
  logic [SLOT_WIDTH:0] history_push_slot;
  logic [OPEN_SET_WIDTH-1:0] history_lookup_set;
  logic [WAYS-1:0] history_hit;
  logic [WAYS-1:0][ORDER_ENTRY_WIDTH-1:0] history_row;
  logic [SLOT_WIDTH:0] history_query_slot;

  assign image_a1 = ingress_all_phase_q[1] ? image_b_q : image_a_q;
  assign history_push = eval_all_apply_valid_a1 && image_a1.change
      && (eval_all_apply_report_a1 || eval_all_apply_accept_a1);

  // Lookups start at phase 1 for the sub-slot A reduction and at phase 3 for sub-slot B.
  assign history_lookup_set = ingress_all_phase_q[1]
      ? (report_first_w3 ? order_set_w3_q : report_set_w3_q)
      : (report_first_w3 ? report_set_w3_q : order_set_w3_q);

  assign history_query_slot = phase_order_write ? order_write.slot : write_q.slot;

  erd_fwd_history #(
      .INDEX_WIDTH(OPEN_SET_WIDTH),
      .ROW_WIDTH  (ORDER_ENTRY_WIDTH),
      .WAYS_USED  (WAYS),
      .DEPTH      (HISTORY_DEPTH)
  ) u_history (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (history_push),
      .push_index      (image_a1.set),
      .push_way        (image_a1.way),
      .push_row        (image_a1.row),
      .push_slot       (history_push_slot),
      .lookup_index    (history_lookup_set),
      .lookup_hit      (history_hit),
      .lookup_row      (history_row),
      .query_slot      (history_query_slot),
      .query_superseded(write_superseded)
  );

  // KILL SCOPE
  // Four lookups, shared by the reductions (phases 1 and 3) and the a0 bypass row (phases 0 and 2).
  order_entry_t [WAYS-1:0] kill_probe_row;
  logic [WAYS-1:0] kill_probe_hit;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      kill_probe_hit[way] = kill_all_global_q || kill_all_session_q[kill_probe_row[way].session]
          || (kill_probe_row[way].account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
              && kill_all_account_q[kill_probe_row[way].account[ACCOUNT_INDEX_WIDTH-1:0]]);
    end
  end

  // SET REDUCTION
  // Store-to-load forwarding as in High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3: each way takes the youngest older write not yet in the array.
  // A report-lane event still in a1 is included because its image is final. An order in a1 is left
  // to the a0 bypass, which is enough because an order never clears a key match. It can clear a mark
  // candidate (a client cancel sets cancel pending), so a visit reduction takes an accepted order's
  // image from its a1 decision.
  logic reduce_b;
  logic reduce_report;
  logic [OPEN_SET_WIDTH-1:0] reduce_set;
  logic reduce_final_valid;
  logic reduce_flight_valid;
  order_entry_t [WAYS-1:0] reduce_array_row;
  order_entry_t [WAYS-1:0] reduce_row;
  logic [WAYS-1:0] reduce_key_match;
  logic [WAYS-1:0] reduce_markable;
  order_candidate_t reduce_candidate;
  order_candidate_t candidate_q;

  assign reduce_b = phase_report_read;
  assign reduce_report = reduce_b ? !report_first_w4 : report_first_w3;
  assign reduce_lane = reduce_b
      ? (report_first_w4 ? ingress_all_order_w4 : ingress_all_report_w4)
      : (report_first_w3 ? ingress_all_report_w3 : ingress_all_order_w3);
  assign reduce_set = reduce_b
      ? (reduce_report ? report_set_w4_q : order_set_w4_q)
      : (reduce_report ? report_set_w3_q : order_set_w3_q);
  assign reduce_final = reduce_b ? image_b_q : image_a_q;
  assign reduce_flight = reduce_b ? image_a_q : image_b_q;
  assign reduce_final_valid = reduce_final.valid && reduce_final.set == reduce_set;
  assign reduce_flight_valid = reduce_flight.change && reduce_flight.set == reduce_set
      && (reduce_flight.report_lane || (reduce_lane.kind == EVENT_VISIT
      && eval_all_apply_valid_a1 && !eval_all_apply_report_a1 && eval_all_apply_accept_a1));
  assign reduce_array_row = !reduce_b && reduce_report ? bank_read_row : set_rows_q;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      if (reduce_flight_valid && reduce_flight.way == WAY_WIDTH'(way)) begin
        reduce_row[way] = reduce_flight.row;
      end else if (reduce_final_valid && reduce_final.way == WAY_WIDTH'(way)) begin
        reduce_row[way] = reduce_final.row;
      end else if (history_hit[way]) begin
        reduce_row[way] = history_row[way];
      end else begin
        reduce_row[way] = reduce_array_row[way];
      end
      reduce_key_match[way] = reduce_row[way].valid
          && reduce_row[way].session == reduce_lane.session[SESSION_INDEX_WIDTH-1:0]
          && reduce_lane.session[SESSION_FIELD_WIDTH-1:SESSION_INDEX_WIDTH] == '0
          && reduce_row[way].client_order_id == reduce_lane.client_order_id;
      reduce_markable[way] = reduce_row[way].valid && !reduce_row[way].cancel_requested
          && !reduce_row[way].cancel_pending
          && kill_probe_hit[way];
    end
  end

  always_comb begin
    logic [WAYS-1:0] wanted;

    if (reduce_lane.kind == EVENT_VISIT) wanted = reduce_markable;
    else if (reduce_lane.kind == EVENT_ACCESS) wanted = WAYS'(1) << reduce_lane.access.way;
    else wanted = reduce_key_match;

    reduce_candidate = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (wanted[way]) begin
        reduce_candidate.row_hit = 1'b1;
        reduce_candidate.row_way = WAY_WIDTH'(way);
      end
    end
    reduce_candidate.row = reduce_row[reduce_candidate.row_way];
    for (int way = 0; way < WAYS; way++) begin
      reduce_candidate.way_valid[way] = reduce_row[way].valid;
    end
    reduce_candidate.set = reduce_set;
    reduce_candidate.report_lane = reduce_report;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) candidate_q <= '0;
    else if (phase_report_read || phase_report_write) candidate_q <= reduce_candidate;
  end

  // A0 BYPASS
  // Sub-slot A takes the B image of the previous window, sub-slot B the A image of its own.
  logic bypass_valid;

  assign bypass_image = ingress_all_phase_q[1] ? image_a_q : image_b_q;
  assign bypass_valid = bypass_image.valid && bypass_image.set == candidate_q.set;

  always_comb begin
    kill_probe_row = reduce_row;
    if (phase_order_read || phase_order_write) kill_probe_row[0] = bypass_image.row;
  end

  // APPLY
  order_flags_t apply_flags;
  order_entry_t apply_row;
  logic [WAY_WIDTH-1:0] apply_way;
  logic apply_change;
  logic apply_visit_mark;
  logic apply_visit_done;
  logic apply_regs_read;
  logic apply_report_hit;

  erd_order_apply u_apply (
      .apply_valid   (eval_all_apply_valid_a0),
      .apply_report  (eval_all_apply_report_a0),
      .apply_event   (eval_all_apply_event_a0),
      .candidate     (candidate_q),
      .bypass_valid  (bypass_valid),
      .bypass_way    (bypass_image.way),
      .bypass_row    (bypass_image.row),
      .bypass_killed (kill_probe_hit[0]),
      .order_products(mul_all_order_products_w4),
      .report_effect (report_otable_effect_a0),
      .write_row     (regs_state_write_row_q[ORDER_ENTRY_WIDTH-1:0]),
      .report_hit    (apply_report_hit),
      .report_entry  (otable_report_entry_a0),
      .expo_hit      (otable_expo_hit_a0),
      .expo_old_entry(otable_expo_old_entry_a0),
      .expo_new_entry(otable_expo_new_entry_a0),
      .flags         (apply_flags),
      .image_row     (apply_row),
      .image_way     (apply_way),
      .image_change  (apply_change),
      .visit_mark    (apply_visit_mark),
      .visit_done    (apply_visit_done),
      .regs_read     (apply_regs_read)
  );

  assign otable_report_hit_a0 = apply_report_hit;

  // A1 OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otable_eval_flags_a1       <= '0;
      otable_kill_visit_mark_a1  <= 1'b0;
      otable_kill_visit_done_a1  <= 1'b0;
      otable_kill_rewalk_a1      <= 1'b0;
      otable_audit_report_hit_a1 <= 1'b0;
      otable_audit_overfill_a1   <= 1'b0;
      otable_regs_read_valid_a1  <= 1'b0;
    end else begin
      otable_eval_flags_a1 <= eval_all_apply_valid_a0 ? apply_flags : '0;
      otable_kill_visit_mark_a1 <= eval_all_apply_valid_a0 && apply_visit_mark;
      otable_kill_visit_done_a1 <= eval_all_apply_valid_a0 && apply_visit_done;
      otable_kill_rewalk_a1      <= eval_all_apply_valid_a0 && apply_report_hit
          && report_otable_effect_a0.rewalk;
      otable_audit_report_hit_a1 <= eval_all_apply_valid_a0 && apply_report_hit;
      otable_audit_overfill_a1   <= eval_all_apply_valid_a0 && apply_report_hit
          && report_otable_effect_a0.overfill;
      otable_regs_read_valid_a1 <= eval_all_apply_valid_a0 && apply_regs_read;
    end
  end

  assign otable_kill_visit_entry_a1 = image_a1.row;
  assign otable_regs_read_row_a1 = image_a1.row;

  // SUB-SLOT IMAGES
  // Checkpointed recovery as in High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 4.6: the accept image is built speculatively, and a reject leaves it invalid,
  // so the unchanged history and array rows stand as the checkpoint.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_a_q <= '0;
      image_b_q <= '0;
    end else begin
      if (phase_order_read) begin
        if (eval_all_apply_valid_a0) image_a_q.row <= apply_row;
        image_a_q.set <= candidate_q.set;
        image_a_q.way <= apply_way;
        image_a_q.report_lane <= eval_all_apply_report_a0;
        image_a_q.change <= eval_all_apply_valid_a0 && apply_change;
      end
      if (phase_order_write) begin
        if (eval_all_apply_valid_a0) image_b_q.row <= apply_row;
        image_b_q.set <= candidate_q.set;
        image_b_q.way <= apply_way;
        image_b_q.report_lane <= eval_all_apply_report_a0;
        image_b_q.change <= eval_all_apply_valid_a0 && apply_change;
      end
      if (phase_report_read) begin
        image_a_q.valid <= history_push;
        image_a_q.slot  <= history_push_slot;
      end
      if (phase_report_write) begin
        image_b_q.valid <= history_push;
        image_b_q.slot  <= history_push_slot;
      end
    end
  end

  // WRITE RECORD
  // Takes the A image before the next A replaces it, then the B image if B is the report lane.
  logic write_take_a;
  logic write_take_b;

  assign write_take_a = phase_order_read;
  assign write_take_b = phase_order_write && image_b_q.valid && image_b_q.report_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_q <= '0;
    else if (write_take_b) write_q <= image_b_q;
    else if (write_take_a) write_q <= image_a_q;
  end

endmodule
