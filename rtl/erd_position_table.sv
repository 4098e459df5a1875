// Position ways with their write history, bypass and delayed write-back.
module erd_position_table
  import erd_pkg::*;
#(
    localparam int LANES = 2,
    localparam int SLOT_WIDTH = $clog2(HISTORY_DEPTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] phase,

    input logic                      init_active,
    input logic [INIT_ROW_WIDTH-1:0] init_row,

    // ROUND W+2 READ, per lane
    input logic [LANES-1:0]                             read_valid_w2,
    input logic [LANES-1:0][    POSITION_SET_WIDTH-1:0] read_set_w2,
    input logic [LANES-1:0][   ACCOUNT_FIELD_WIDTH-1:0] read_account_w2,
    input logic [LANES-1:0][INSTRUMENT_FIELD_WIDTH-1:0] read_instrument_w2,
    input logic [LANES-1:0]                             read_forced_w2,      // access names its way
    input logic [LANES-1:0][             WAY_WIDTH-1:0] read_way_w2,

    // SUB-SLOT A OWNER
    input logic first_report_w3,
    input logic first_report_w4,

    // APPLY
    input  logic                                         apply_valid_a0,
    input  logic                                         apply_report_a0,
    input  logic            [   ACCOUNT_FIELD_WIDTH-1:0] apply_account_a0,
    input  logic            [INSTRUMENT_FIELD_WIDTH-1:0] apply_instrument_a0,
    input  logic                                         apply_forced_a0,
    input  logic            [             WAY_WIDTH-1:0] apply_way_a0,
    output logic                                         entry_found_a0,
    output logic                                         entry_free_a0,
    output position_entry_t                              entry_row_a0,

    input  logic            apply_valid_a1,
    input  logic            apply_report_a1,
    input  logic            push_valid_a1,
    input  position_entry_t post_row_a1,
    output position_entry_t image_q
);

  // Report-lane data arrives one cycle after the order lane, so each slot picks its lane by phase bit 0.
  logic slot_lane;
  logic capture_lane;
  logic capture_cycle;
  logic window_end;

  assign slot_lane = phase[0];
  assign capture_lane = !phase[0];
  assign capture_cycle = phase == PHASE_REPORT_READ || phase == PHASE_ORDER_WRITE;
  assign window_end = phase == PHASE_REPORT_WRITE;

  // WAY BANKS
  logic [WAYS-1:0] bank_enable;
  logic bank_write;
  logic [POSITION_SET_WIDTH-1:0] bank_address;
  position_entry_t bank_write_row;
  position_entry_t [WAYS-1:0] bank_read_row;

  for (genvar way = 0; way < WAYS; way++) begin : g_bank
    erd_sram_sp #(
        .DEPTH(POSITION_SETS),
        .WIDTH(POSITION_ENTRY_WIDTH)
    ) u_bank (
        .clk           (clk),
        .ram_enable    (bank_enable[way]),
        .ram_write     (bank_write),
        .ram_address   (bank_address),
        .ram_write_data(bank_write_row),
        .ram_read_data (bank_read_row[way])
    );
  end

  // CAPTURE AT W+2
  // Only match and valid bits and one row go forward: the matched way, or the way an access names.
  logic [LANES-1:0][WAYS-1:0] array_valid_w2;
  logic [LANES-1:0][WAYS-1:0] array_match_w2;
  position_entry_t [LANES-1:0] array_row_w2;
  logic [WAYS-1:0] capture_valid;
  logic [WAYS-1:0] capture_match;
  position_entry_t capture_row;

  always_comb begin
    capture_row = '0;
    for (int way = 0; way < WAYS; way++) begin
      capture_valid[way] = bank_read_row[way].valid;
      capture_match[way] = bank_read_row[way].valid
          && bank_read_row[way].account == read_account_w2[capture_lane]
          && bank_read_row[way].instrument == read_instrument_w2[capture_lane];
      if (read_forced_w2[capture_lane] ? read_way_w2[capture_lane] == WAY_WIDTH'(way)
                                       : capture_match[way]) begin
        capture_row |= bank_read_row[way];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (capture_cycle && capture_lane == 1'(lane) && read_valid_w2[lane]) begin
        array_valid_w2[lane] <= capture_valid;
        array_match_w2[lane] <= capture_match;
        array_row_w2[lane]   <= capture_row;
      end
    end
  end

  // ROUND STAGES
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] set_w3;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] set_w4;
  logic [LANES-1:0][WAYS-1:0] array_valid_w3;
  logic [LANES-1:0][WAYS-1:0] array_valid_w4;
  logic [LANES-1:0][WAYS-1:0] array_match_w3;
  logic [LANES-1:0][WAYS-1:0] array_match_w4;
  position_entry_t [LANES-1:0] array_row_w3;
  position_entry_t [LANES-1:0] array_row_w4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_w3 <= '0;
      set_w4 <= '0;
    end else if (window_end) begin
      set_w3 <= read_set_w2;
      set_w4 <= set_w3;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      array_valid_w3 <= array_valid_w2;
      array_valid_w4 <= array_valid_w3;
      array_match_w3 <= array_match_w2;
      array_match_w4 <= array_match_w3;
      array_row_w3   <= array_row_w2;
      array_row_w4   <= array_row_w3;
    end
  end

  // HISTORY
  // Sub-slot A looks up at W+3 phase 2 and sub-slot B at W+4 phase 0, two cycles before each a0.
  logic [POSITION_SET_WIDTH-1:0] lookup_set;
  logic [WAYS-1:0] history_hit;
  position_entry_t [WAYS-1:0] history_row;
  logic [POSITION_SET_WIDTH-1:0] apply_set_q;
  logic [WAY_WIDTH-1:0] apply_way_q;
  logic [SLOT_WIDTH:0] push_slot;
  logic [SLOT_WIDTH:0] query_slot;
  logic query_superseded;

  assign lookup_set = phase == PHASE_ORDER_WRITE ? set_w3[first_report_w3]
                                                 : set_w4[!first_report_w4];

  erd_fwd_history #(
      .INDEX_WIDTH(POSITION_SET_WIDTH),
      .ROW_WIDTH  (POSITION_ENTRY_WIDTH),
      .WAYS_USED  (WAYS),
      .DEPTH      (HISTORY_DEPTH)
  ) u_history (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_valid_a1),
      .push_index      (apply_set_q),
      .push_way        (apply_way_q),
      .push_row        (post_row_a1),
      .push_slot       (push_slot),
      .lookup_index    (lookup_set),
      .lookup_hit      (history_hit),
      .lookup_row      (history_row),
      .query_slot      (query_slot),
      .query_superseded(query_superseded)
  );

  // FORWARDING
  // Store-to-load forwarding rule (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3): per way, the youngest older write in the bypass or the history wins, and
  // the array row counts only when neither holds that way.
  logic pushed_q;
  logic pushed_lane_q;
  logic [POSITION_SET_WIDTH-1:0] pushed_set_q;
  logic [WAY_WIDTH-1:0] pushed_way_q;
  logic [SLOT_WIDTH:0] pushed_slot_q;

  logic apply_lane;
  logic [POSITION_SET_WIDTH-1:0] apply_set;
  logic [WAYS-1:0] newer_hit;
  logic [WAYS-1:0] effective_valid;
  logic [WAYS-1:0] effective_match;
  logic [WAYS-1:0] way_select;
  logic [WAY_WIDTH-1:0] match_way;
  logic [WAY_WIDTH-1:0] free_way;
  logic [WAY_WIDTH-1:0] apply_way;
  position_entry_t [WAYS-1:0] newer_row;

  assign apply_lane = apply_report_a0;
  assign apply_set  = set_w4[apply_lane];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic bypass_hit;
      bypass_hit = pushed_q && pushed_set_q == apply_set && pushed_way_q == WAY_WIDTH'(way);
      newer_hit[way] = bypass_hit || history_hit[way];
      newer_row[way] = bypass_hit ? image_q : history_row[way];
      effective_valid[way] = newer_hit[way] ? newer_row[way].valid
                                            : array_valid_w4[apply_lane][way];
      effective_match[way] = newer_hit[way] ? newer_row[way].valid
              && newer_row[way].account == apply_account_a0
              && newer_row[way].instrument == apply_instrument_a0
          : array_match_w4[apply_lane][way];
    end
  end

  // lowest matching way, lowest free way
  always_comb begin
    match_way = '0;
    free_way  = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (effective_match[way]) match_way = WAY_WIDTH'(way);
      if (!effective_valid[way]) free_way = WAY_WIDTH'(way);
    end
  end

  assign entry_found_a0 = |effective_match;
  assign entry_free_a0 = !(&effective_valid);
  assign apply_way = apply_forced_a0 ? apply_way_a0 : entry_found_a0 ? match_way : free_way;

  // A way that is neither matched nor named gives an empty row, so a new entry starts from zero.
  always_comb begin
    entry_row_a0 = '0;
    for (int way = 0; way < WAYS; way++) begin
      way_select[way] = apply_forced_a0 ? apply_way_a0 == WAY_WIDTH'(way) : effective_match[way];
      if (way_select[way]) begin
        entry_row_a0 |= newer_hit[way] ? newer_row[way] : array_row_w4[apply_lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_set_q <= '0;
      apply_way_q <= '0;
    end else if (apply_valid_a0) begin
      apply_set_q <= apply_set;
      apply_way_q <= apply_way;
    end
  end

  // POST-IMAGE AND BYPASS
  // The bypass counts only for the sub-slot right after a push, so it is cleared in every a1 cycle
  // without one.
  always_ff @(posedge clk) begin
    if (apply_valid_a1) image_q <= post_row_a1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q      <= 1'b0;
      pushed_lane_q <= 1'b0;
      pushed_set_q  <= '0;
      pushed_way_q  <= '0;
      pushed_slot_q <= '0;
    end else if (phase[0]) begin
      pushed_q <= apply_valid_a1 && push_valid_a1;
      if (apply_valid_a1 && push_valid_a1) begin
        pushed_lane_q <= apply_report_a1;
        pushed_set_q  <= apply_set_q;
        pushed_way_q  <= apply_way_q;
        pushed_slot_q <= push_slot;
      end
    end
  end

  // WRITE-BACK AT W+5
  // At the end of W+4 the sub-slot A push is still in the bypass registers and the sub-slot B push
  // is on the push inputs. Each lane keeps its own until its write slot in the next round.
  logic [LANES-1:0] pending_valid_q;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] pending_set_q;
  logic [LANES-1:0][WAY_WIDTH-1:0] pending_way_q;
  logic [LANES-1:0][SLOT_WIDTH:0] pending_slot_q;
  position_entry_t [LANES-1:0] pending_row_q;
  logic [LANES-1:0] pending_from_a;
  logic [LANES-1:0] pending_from_b;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pending_from_b[lane] = apply_valid_a1 && push_valid_a1 && apply_report_a1 == 1'(lane);
      pending_from_a[lane] = pushed_q && pushed_lane_q == 1'(lane);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
    end else if (window_end) begin
      pending_valid_q <= pending_from_a | pending_from_b;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (window_end && pending_from_b[lane]) begin
        pending_set_q[lane]  <= apply_set_q;
        pending_way_q[lane]  <= apply_way_q;
        pending_slot_q[lane] <= push_slot;
        pending_row_q[lane]  <= post_row_a1;
      end else if (window_end && pending_from_a[lane]) begin
        pending_set_q[lane]  <= pushed_set_q;
        pending_way_q[lane]  <= pushed_way_q;
        pending_slot_q[lane] <= pushed_slot_q;
        pending_row_q[lane]  <= image_q;
      end
    end
  end

  // A younger applied write to the same set and way already carries this change.
  logic write_now;

  assign query_slot = pending_slot_q[slot_lane];
  assign write_now  = phase[1] && pending_valid_q[slot_lane] && !query_superseded;

  // SLOT MUX
  // Init writes the empty row into every way of each set below the table depth.
  logic init_in_range;

  assign init_in_range = {1'b0, init_row} < (INIT_ROW_WIDTH + 1)'(POSITION_SETS);

  always_comb begin
    if (init_active) begin
      bank_enable    = {WAYS{init_in_range}};
      bank_write     = 1'b1;
      bank_address   = init_row[POSITION_SET_WIDTH-1:0];
      bank_write_row = '0;
    end else if (phase[1]) begin
      for (int way = 0; way < WAYS; way++) begin
        bank_enable[way] = write_now && pending_way_q[slot_lane] == WAY_WIDTH'(way);
      end
      bank_write     = 1'b1;
      bank_address   = pending_set_q[slot_lane];
      bank_write_row = pending_row_q[slot_lane];
    end else begin
      bank_enable    = {WAYS{read_valid_w2[slot_lane]}};
      bank_write     = 1'b0;
      bank_address   = read_set_w2[slot_lane];
      bank_write_row = '0;
    end
  end

endmodule
