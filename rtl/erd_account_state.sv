// Account state rows with their write history, bypass and delayed write-back.
module erd_account_state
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
    input  logic [    LANES-1:0]                          read_valid_w2,
    input  logic [    LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] read_index_w2,
    output logic [TOD_WIDTH-1:0]                          order_bucket_time_w3,

    // SUB-SLOT A OWNER
    input logic first_report_w3,
    input logic first_report_w4,

    // APPLY
    input  logic           apply_valid_a0,
    input  logic           apply_report_a0,
    output account_state_t row_a0,

    input  logic           apply_valid_a1,
    input  logic           apply_report_a1,
    input  logic           push_valid_a1,
    input  account_state_t post_row_a1,
    output account_state_t image_q
);

  localparam int LANE_ORDER = 0;
  localparam logic [WAY_WIDTH-1:0] ONLY_WAY = '0;

  // Report-lane data arrives one cycle after the order lane, so each slot picks its lane by phase bit 0.
  logic slot_lane;
  logic capture_lane;
  logic capture_cycle;
  logic window_end;

  assign slot_lane = phase[0];
  assign capture_lane = !phase[0];
  assign capture_cycle = phase == PHASE_REPORT_READ || phase == PHASE_ORDER_WRITE;
  assign window_end = phase == PHASE_REPORT_WRITE;

  // ARRAY
  logic ram_enable;
  logic ram_write;
  logic [ACCOUNT_INDEX_WIDTH-1:0] ram_address;
  account_state_t ram_write_row;
  account_state_t ram_read_row;

  erd_sram_sp #(
      .DEPTH(ACCOUNTS),
      .WIDTH(ACCOUNT_STATE_WIDTH)
  ) u_array (
      .clk           (clk),
      .ram_enable    (ram_enable),
      .ram_write     (ram_write),
      .ram_address   (ram_address),
      .ram_write_data(ram_write_row),
      .ram_read_data (ram_read_row)
  );

  // CAPTURE AND ROUND STAGES
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] index_w3;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] index_w4;
  account_state_t [LANES-1:0] array_row_w2;
  account_state_t [LANES-1:0] array_row_w3;
  account_state_t [LANES-1:0] array_row_w4;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (capture_cycle && capture_lane == 1'(lane) && read_valid_w2[lane]) begin
        array_row_w2[lane] <= ram_read_row;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_w3 <= '0;
      index_w4 <= '0;
    end else if (window_end) begin
      index_w3 <= read_index_w2;
      index_w4 <= index_w3;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      array_row_w3 <= array_row_w2;
      array_row_w4 <= array_row_w3;
    end
  end

  // The array time feeds the refill, which is computed before the loop.
  assign order_bucket_time_w3 = array_row_w3[LANE_ORDER].bucket_time;

  // HISTORY
  // Sub-slot A looks up at W+3 phase 2 and sub-slot B at W+4 phase 0, two cycles before each a0.
  logic [ACCOUNT_INDEX_WIDTH-1:0] lookup_index;
  logic history_hit;
  account_state_t history_row;
  logic [ACCOUNT_INDEX_WIDTH-1:0] apply_index_q;
  logic [SLOT_WIDTH:0] push_slot;
  logic [SLOT_WIDTH:0] query_slot;
  logic query_superseded;

  assign lookup_index = phase == PHASE_ORDER_WRITE ? index_w3[first_report_w3]
                                                   : index_w4[!first_report_w4];

  erd_fwd_history #(
      .INDEX_WIDTH(ACCOUNT_INDEX_WIDTH),
      .ROW_WIDTH  (ACCOUNT_STATE_WIDTH),
      .WAYS_USED  (1),
      .DEPTH      (HISTORY_DEPTH)
  ) u_history (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push_valid_a1),
      .push_index      (apply_index_q),
      .push_way        (ONLY_WAY),
      .push_row        (post_row_a1),
      .push_slot       (push_slot),
      .lookup_index    (lookup_index),
      .lookup_hit      (history_hit),
      .lookup_row      (history_row),
      .query_slot      (query_slot),
      .query_superseded(query_superseded)
  );

  // FORWARDING
  // Store-to-load forwarding rule (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3): the bypass of the sub-slot just before wins over the history, and the
  // array row counts only when neither holds the row.
  logic pushed_q;
  logic pushed_lane_q;
  logic [ACCOUNT_INDEX_WIDTH-1:0] pushed_index_q;
  logic [SLOT_WIDTH:0] pushed_slot_q;
  logic apply_lane;
  logic [ACCOUNT_INDEX_WIDTH-1:0] apply_index;
  logic bypass_hit;

  assign apply_lane = apply_report_a0;
  assign apply_index = index_w4[apply_lane];
  assign bypass_hit = pushed_q && pushed_index_q == apply_index;
  assign row_a0 = bypass_hit ? image_q : history_hit ? history_row : array_row_w4[apply_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_index_q <= '0;
    end else if (apply_valid_a0) begin
      apply_index_q <= apply_index;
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
      pushed_q       <= 1'b0;
      pushed_lane_q  <= 1'b0;
      pushed_index_q <= '0;
      pushed_slot_q  <= '0;
    end else if (phase[0]) begin
      pushed_q <= apply_valid_a1 && push_valid_a1;
      if (apply_valid_a1 && push_valid_a1) begin
        pushed_lane_q  <= apply_report_a1;
        pushed_index_q <= apply_index_q;
        pushed_slot_q  <= push_slot;
      end
    end
  end

  // WRITE-BACK AT W+5
  // At the end of W+4 the sub-slot A push is still in the bypass registers and the sub-slot B push
  // is on the push inputs. Each lane keeps its own until its write slot in the next round.
  logic [LANES-1:0] pending_valid_q;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] pending_index_q;
  logic [LANES-1:0][SLOT_WIDTH:0] pending_slot_q;
  account_state_t [LANES-1:0] pending_row_q;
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
        pending_index_q[lane] <= apply_index_q;
        pending_slot_q[lane]  <= push_slot;
        pending_row_q[lane]   <= post_row_a1;
      end else if (window_end && pending_from_a[lane]) begin
        pending_index_q[lane] <= pushed_index_q;
        pending_slot_q[lane]  <= pushed_slot_q;
        pending_row_q[lane]   <= image_q;
      end
    end
  end

  // A younger applied write to the same row already carries this change.
  logic write_now;

  assign query_slot = pending_slot_q[slot_lane];
  assign write_now  = phase[1] && pending_valid_q[slot_lane] && !query_superseded;

  // SLOT MUX
  // Init writes the empty row into each row below the table depth.
  logic init_in_range;

  assign init_in_range = {1'b0, init_row} < (INIT_ROW_WIDTH + 1)'(ACCOUNTS);

  always_comb begin
    if (init_active) begin
      ram_enable    = init_in_range;
      ram_write     = 1'b1;
      ram_address   = init_row[ACCOUNT_INDEX_WIDTH-1:0];
      ram_write_row = '0;
    end else if (phase[1]) begin
      ram_enable    = write_now;
      ram_write     = 1'b1;
      ram_address   = pending_index_q[slot_lane];
      ram_write_row = pending_row_q[slot_lane];
    end else begin
      ram_enable    = read_valid_w2[slot_lane];
      ram_write     = 1'b0;
      ram_address   = read_index_w2[slot_lane];
      ram_write_row = '0;
    end
  end

endmodule
