module erd_fwd_history_prop
  import erd_pkg::*;
#(
    parameter int INDEX_WIDTH = 2,
    parameter int ROW_WIDTH = 4,
    parameter int WAYS_USED = WAYS,
    parameter int DEPTH = 4,
    localparam int SLOT_WIDTH = $clog2(DEPTH),
    localparam int AGE_WIDTH = $clog2(DEPTH + 2)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic [INDEX_WIDTH-1:0] push_index,
    input logic [  WAY_WIDTH-1:0] push_way,
    input logic [  ROW_WIDTH-1:0] push_row,
    input logic [INDEX_WIDTH-1:0] lookup_index,
    input logic [   SLOT_WIDTH:0] query_slot
);

  localparam logic [AGE_WIDTH-1:0] AGE_OLDEST = AGE_WIDTH'(DEPTH);

  logic [ SLOT_WIDTH:0]                push_slot;
  logic [WAYS_USED-1:0]                lookup_hit;
  logic [WAYS_USED-1:0][ROW_WIDTH-1:0] lookup_row;
  logic                                query_superseded;

  erd_fwd_history #(
      .INDEX_WIDTH(INDEX_WIDTH),
      .ROW_WIDTH  (ROW_WIDTH),
      .WAYS_USED  (WAYS_USED),
      .DEPTH      (DEPTH)
  ) u_history (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_valid),
      .push_index      (push_index),
      .push_way        (push_way),
      .push_row        (push_row),
      .push_slot       (push_slot),
      .lookup_index    (lookup_index),
      .lookup_hit      (lookup_hit),
      .lookup_row      (lookup_row),
      .query_slot      (query_slot),
      .query_superseded(query_superseded)
  );

  // RESET
  logic started_q = 1'b0;
  logic checking;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  assign checking = started_q && rst_n;

  // PUSH COUNT
  logic [SLOT_WIDTH:0] push_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_count_q <= '0;
    else if (push_valid) push_count_q <= push_count_q + 1'b1;
  end

  // TRACKED INDEX AND WAY
  // read_slang drops the anyconst attribute, so tracked values are held registers with a free
  // initial value, which the solver picks like constants.
  logic [INDEX_WIDTH-1:0] tracked_index;
  logic [  WAY_WIDTH-1:0] tracked_way;

  always_ff @(posedge clk) begin
    tracked_index <= tracked_index;
    tracked_way   <= tracked_way;
  end

  always_comb assume (int'(tracked_way) < WAYS_USED);

  // Age 1 is the newest push and age DEPTH the oldest still in the ring. Age 0 means none yet.
  logic tracked_push;
  logic [AGE_WIDTH-1:0] tracked_age_q;
  logic [ROW_WIDTH-1:0] tracked_row_q;
  logic tracked_in_ring;

  assign tracked_push = push_valid && push_index == tracked_index && push_way == tracked_way;
  assign tracked_in_ring = tracked_age_q != '0 && tracked_age_q <= AGE_OLDEST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tracked_age_q <= '0;
    else if (tracked_push) tracked_age_q <= AGE_WIDTH'(1);
    else if (push_valid && tracked_in_ring) tracked_age_q <= tracked_age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (tracked_push) tracked_row_q <= push_row;
  end

  // EXPECTED LOOKUP, two cycles
  logic check_lookup_q1;
  logic check_lookup_q2;
  logic expect_hit_q1;
  logic expect_hit_q2;
  logic [ROW_WIDTH-1:0] expect_row_q1;
  logic [ROW_WIDTH-1:0] expect_row_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_lookup_q1 <= 1'b0;
      check_lookup_q2 <= 1'b0;
    end else begin
      check_lookup_q1 <= lookup_index == tracked_index;
      check_lookup_q2 <= check_lookup_q1;
    end
  end

  always_ff @(posedge clk) begin
    expect_hit_q1 <= tracked_in_ring;
    expect_row_q1 <= tracked_row_q;
    expect_hit_q2 <= expect_hit_q1;
    expect_row_q2 <= expect_row_q1;
  end

  // TRACKED SLOT
  // The newest push made at the tracked slot number, and whether a later push hit its index and way.
  logic [SLOT_WIDTH:0] query_tracked_slot;
  logic query_push;
  logic query_match;
  logic [AGE_WIDTH-1:0] query_age_q;
  logic [INDEX_WIDTH-1:0] query_index_q;
  logic [WAY_WIDTH-1:0] query_way_q;
  logic query_superseded_q;
  logic query_in_ring;

  always_ff @(posedge clk) query_tracked_slot <= query_tracked_slot;

  assign query_push = push_valid && push_count_q == query_tracked_slot;
  assign query_match = push_index == query_index_q && push_way == query_way_q;
  assign query_in_ring = query_age_q != '0 && query_age_q <= AGE_OLDEST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_age_q <= '0;
      query_superseded_q <= 1'b0;
    end else if (query_push) begin
      query_age_q <= AGE_WIDTH'(1);
      query_superseded_q <= 1'b0;
    end else if (push_valid && query_in_ring) begin
      query_age_q <= query_age_q + 1'b1;
      if (query_match) query_superseded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (query_push) begin
      query_index_q <= push_index;
      query_way_q   <= push_way;
    end
  end

  // PUSH SLOT
  always_comb begin
    if (checking) push_slot_a : assert (push_slot == push_count_q);
  end

  // LOOKUP
  always_comb begin
    if (checking && check_lookup_q2) begin
      lookup_hit_a : assert (lookup_hit[tracked_way] == expect_hit_q2);
      lookup_row_a : assert (!expect_hit_q2 || lookup_row[tracked_way] == expect_row_q2);
    end
  end

  // SUPERSEDED QUERY
  always_comb begin
    if (checking && query_slot == query_tracked_slot && query_in_ring) begin
      superseded_a : assert (query_superseded == query_superseded_q);
    end
  end

endmodule
