// Position ways with their write history, the round's resolve and the write-back of its images.
module erd_position_table
  import erd_pkg::*;
#(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2,
    localparam int KEY_WIDTH = ACCOUNT_FIELD_WIDTH + INSTRUMENT_FIELD_WIDTH
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PHASES-1:0] phase,

    input logic                      init_active,
    input logic [INIT_ROW_WIDTH-1:0] init_row,

    // ROUND W+2 READ
    input logic [LANES-1:0]                         read_valid_w2,
    input logic [LANES-1:0][POSITION_SET_WIDTH-1:0] read_set_w2,
    input logic [LANES-1:0][         KEY_WIDTH-1:0] read_key_w2,
    input logic [LANES-1:0]                         read_named_w2,  // an access names its way
    input logic [LANES-1:0][         WAY_WIDTH-1:0] read_way_w2,

    // ROUND W+3 MERGE
    input logic [LANES-1:0][POSITION_SET_WIDTH-1:0] lookup_set_w3,
    input logic [LANES-1:0][         KEY_WIDTH-1:0] lookup_key_w3,
    input logic [LANES-1:0]                         lookup_named_w3,
    input logic [LANES-1:0][         WAY_WIDTH-1:0] lookup_way_w3,

    // ROUND W+4
    input logic [LANES-1:0]                         round_named_l0,
    input logic [LANES-1:0][         WAY_WIDTH-1:0] round_way_l0,
    input logic [LANES-1:0][POSITION_SET_WIDTH-1:0] round_set,
    input logic                                     report_first,

    // L0 VIEWS
    output position_entry_t [LANES-1:0]                entry_l1,  // zero when not found
    output logic            [LANES-1:0]                found_l1,
    output logic            [LANES-1:0][WAY_WIDTH-1:0] way_l1,
    output logic            [LANES-1:0][     WAYS-1:0] valid_l1,

    // IMAGES, L3
    input position_entry_t                                         order_image,
    input logic                                                    order_writes,
    input logic            [WAY_WIDTH-1:0]                         order_way,
    input position_entry_t [ OUTCOMES-1:0]                         report_image,
    input logic            [ OUTCOMES-1:0]                         report_writes,
    input logic            [ OUTCOMES-1:0][         WAY_WIDTH-1:0] report_way,
    input logic            [    LANES-1:0][         KEY_WIDTH-1:0] next_key_w3,
    input logic            [    LANES-1:0][POSITION_SET_WIDTH-1:0] next_set_w3,

    // DECISION, L4
    input  logic                           decision_l4,
    output position_entry_t                order_image_l4,
    output position_entry_t [OUTCOMES-1:0] report_image_l4
);

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [KEY_WIDTH-1:0] key_of(input position_entry_t entry);
    return {entry.account, entry.instrument};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // IMAGES OF THE LAST ROUND
  // They hold from the end of L3 until the end of the next L3, through both write slots.
  position_entry_t order_image_q;
  logic [WAY_WIDTH-1:0] order_way_q;
  logic [POSITION_SET_WIDTH-1:0] order_set_q;
  position_entry_t [OUTCOMES-1:0] report_image_q;
  logic [OUTCOMES-1:0][WAY_WIDTH-1:0] report_way_q;
  logic [POSITION_SET_WIDTH-1:0] report_set_q;
  logic order_writes_q;
  logic [OUTCOMES-1:0] report_writes_q;
  logic report_first_q;
  logic shared_set;

  assign shared_set = order_set_q == report_set_q;

  // WAY BANKS AND HISTORY
  position_entry_t [WAYS-1:0] bank_read_row;
  logic [LANES-1:0][WAYS-1:0] history_hit;
  logic [LANES-1:0][WAYS-1:0][POSITION_ENTRY_WIDTH-1:0] history_row;

  erd_table_banks #(
      .DEPTH    (POSITION_SETS),
      .WAYS_USED(WAYS),
      .WIDTH    (POSITION_ENTRY_WIDTH)
  ) u_banks (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase            (phase),
      .init_active      (init_active),
      .init_row         (init_row),
      .read_valid_w2    (read_valid_w2),
      .read_set_w2      (read_set_w2),
      .read_row         (bank_read_row),
      .lookup_set_w3    (lookup_set_w3),
      .history_hit      (history_hit),
      .history_row      (history_row),
      .order_image      (order_image_q),
      .order_writes     (order_writes_q),
      .order_way        (order_way_q),
      .order_set        (order_set_q),
      .report_image     (report_image_q),
      .report_writes    (report_writes_q),
      .report_way       (report_way_q),
      .report_set       (report_set_q),
      .report_first     (report_first_q),
      .same_set         (shared_set),
      .decision_l4      (decision_l4),
      // verilator lint_off PINCONNECTEMPTY
      .report_writes_l4 (),                 // read by the open-order table only
      .report_outcome_l5()
      // verilator lint_on PINCONNECTEMPTY
  );

  // CAPTURE, round W+2
  // Keys are unique in a set, so only the matched or named way's row is kept with the way bits.
  logic capture_lane;
  logic [WAYS-1:0] capture_valid;
  logic [WAYS-1:0] capture_match;
  position_entry_t capture_row;
  logic [LANES-1:0][WAYS-1:0] array_valid_q;
  logic [LANES-1:0][WAYS-1:0] array_match_q;
  position_entry_t [LANES-1:0] array_row_q;

  assign capture_lane = phase[3];

  always_comb begin
    capture_row = '0;
    for (int way = 0; way < WAYS; way++) begin
      capture_valid[way] = bank_read_row[way].valid;
      capture_match[way] = bank_read_row[way].valid &&
          key_of(bank_read_row[way]) == read_key_w2[capture_lane];
      if (read_named_w2[capture_lane] ? read_way_w2[capture_lane] == WAY_WIDTH'(way)
                                      : capture_match[way]) begin
        capture_row |= bank_read_row[way];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (phase[2+lane] && read_valid_w2[lane]) begin
        array_valid_q[lane] <= capture_valid;
        array_match_q[lane] <= capture_match;
        array_row_q[lane]   <= capture_row;
      end
    end
  end


  // MERGE, phase 1 of round W+3
  // A way held by the history takes the history row, so the captured row stands only where the
  // history has nothing newer.
  logic [LANES-1:0][WAYS-1:0] early_valid;
  logic [LANES-1:0][WAYS-1:0] early_match;
  position_entry_t [LANES-1:0] early_row;
  logic [LANES-1:0][WAYS-1:0] early_valid_q;
  logic [LANES-1:0][WAYS-1:0] early_match_q;
  position_entry_t [LANES-1:0] early_row_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      position_entry_t [WAYS-1:0] rows;
      logic captured_kept;
      captured_kept = 1'b1;
      for (int way = 0; way < WAYS; way++) begin
        rows[way] = history_row[lane][way];
        early_valid[lane][way] = history_hit[lane][way] ? rows[way].valid
                                                        : array_valid_q[lane][way];
        early_match[lane][way] = history_hit[lane][way] ?
            rows[way].valid && key_of(rows[way]) == lookup_key_w3[lane] : array_match_q[lane][way];
      end
      early_row[lane] = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (history_hit[lane][way] && (lookup_named_w3[lane]
            ? lookup_way_w3[lane] == WAY_WIDTH'(way) : early_match[lane][way])) begin
          early_row[lane] |= rows[way];
          captured_kept = 1'b0;
        end
        if (history_hit[lane][way] && !lookup_named_w3[lane] && array_match_q[lane][way]) begin
          captured_kept = 1'b0;
        end
      end
      if (lookup_named_w3[lane] && history_hit[lane][lookup_way_w3[lane]]) captured_kept = 1'b0;
      if (captured_kept) early_row[lane] = array_row_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (phase[1]) begin
      early_valid_q <= early_valid;
      early_match_q <= early_match;
      early_row_q   <= early_row;
    end
  end

  // BYPASS BITS OF THE ROUND'S IMAGES, L3
  image_bits_t [LANES-1:0] order_bypass_next;
  image_bits_t [OUTCOMES-1:0][LANES-1:0] report_bypass_next;
  image_bits_t [LANES-1:0] order_bypass_q;
  image_bits_t [OUTCOMES-1:0][LANES-1:0] report_bypass_q;
  logic order_later_q;

  function automatic image_bits_t covering(input position_entry_t image, input logic covers,
                                           input logic [WAY_WIDTH-1:0] way,
                                           input logic [KEY_WIDTH-1:0] key, input logic same_set);
    image_bits_t bits;
    bits = '0;
    bits.covers = covers && same_set;
    bits.way = way;
    bits.valid = image.valid;
    bits.match = image.valid && key_of(image) == key;
    return bits;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      order_bypass_next[lane] = covering(order_image, order_writes, order_way, next_key_w3[lane],
                                         round_set[0] == next_set_w3[lane]);
      for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
        report_bypass_next[outcome][lane] = covering(
          report_image[outcome],
          report_writes[outcome],
          report_way[outcome],
          next_key_w3[lane],
          round_set[1] == next_set_w3[lane]
        );
      end
    end
  end

  // The open-order table registers a round record like this one, but it splits its order image
  // into the accept entry and three reject fields and keeps order bypass bits per outcome, so one
  // shared module would have to carry both layouts.
  always_ff @(posedge clk) begin
    if (phase[3]) begin
      order_image_q   <= order_image;
      order_way_q     <= order_way;
      order_set_q     <= round_set[0];
      report_image_q  <= report_image;
      report_way_q    <= report_way;
      report_set_q    <= round_set[1];
      order_bypass_q  <= order_bypass_next;
      report_bypass_q <= report_bypass_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_writes_q  <= 1'b0;
      report_writes_q <= '0;
      report_first_q  <= 1'b0;
      order_later_q   <= 1'b0;
    end else if (phase[3]) begin
      order_writes_q  <= order_writes;
      report_writes_q <= report_writes;
      report_first_q  <= report_first;
      order_later_q   <= order_writes && report_first;
    end
  end

  // RESOLVE, L0
  // Store-to-load forwarding (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3): per way the younger image of round W+3, else the older, else the merged
  // history and array view.
  logic decision;

  assign decision = decision_l4;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_resolve
    // Position images have no place or markable bits.
    // verilator lint_off UNUSEDSIGNAL
    image_bits_t order_bits;
    image_bits_t report_bits;
    // verilator lint_on UNUSEDSIGNAL
    logic [WAYS-1:0] valid;
    logic [WAYS-1:0] match;
    logic [WAYS-1:0] from_order;
    logic [WAYS-1:0] from_report;
    logic [WAY_WIDTH-1:0] match_way;
    logic [WAY_WIDTH-1:0] chosen_way;
    position_entry_t chosen_row;

    assign order_bits  = order_bypass_q[lane];
    assign report_bits = report_bypass_q[decision][lane];

    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        logic order_covers;
        logic report_covers;
        order_covers = decision && order_bits.covers && order_bits.way == WAY_WIDTH'(way);
        report_covers = report_bits.covers && report_bits.way == WAY_WIDTH'(way);
        from_report[way] = report_covers && !(order_covers && order_later_q);
        from_order[way] = order_covers && !from_report[way];
        valid[way] = from_report[way] ? report_bits.valid
                   : from_order[way] ? order_bits.valid : early_valid_q[lane][way];
        match[way] = from_report[way] ? report_bits.match
                   : from_order[way] ? order_bits.match : early_match_q[lane][way];
      end

      match_way  = lowest_way(match);
      chosen_way = round_named_l0[lane] ? round_way_l0[lane] : match_way;
      if (from_report[chosen_way]) chosen_row = report_image_q[decision];
      else if (from_order[chosen_way]) chosen_row = order_image_q;
      else chosen_row = early_row_q[lane];
      if (!round_named_l0[lane] && match == '0) chosen_row = '0;
    end

    always_ff @(posedge clk) begin
      if (phase[0]) begin
        entry_l1[lane] <= chosen_row;
        found_l1[lane] <= match != '0;
        way_l1[lane]   <= chosen_way;
        valid_l1[lane] <= valid;
      end
    end
  end


  assign order_image_l4  = order_image_q;
  assign report_image_l4 = report_image_q;

endmodule
