// Account state rows with their write history, the round's resolve and the write-back of its images.
module erd_account_state
  import erd_pkg::*;
#(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PHASES-1:0] phase,

    input logic                      init_active,
    input logic [INIT_ROW_WIDTH-1:0] init_row,

    // ROUND W+2 READ
    input logic [LANES-1:0]                          read_valid_w2,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] read_index_w2,

    // ROUND W+3 MERGE
    input  logic [    LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] lookup_index_w3,
    output logic [TOD_WIDTH-1:0]                          order_bucket_time_w3,

    // ROUND W+4
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] round_index,
    input logic                                      report_first,

    // L0 VIEWS
    output account_state_t [LANES-1:0] row_l1,

    // IMAGES, L3, per lane and outcome of the round's order
    input account_state_t [LANES-1:0][OUTCOMES-1:0] image,
    input logic [LANES-1:0][OUTCOMES-1:0] image_writes,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] next_index_w3,

    // DECISION, L4
    input  logic                                     decision_l4,
    output account_state_t [LANES-1:0][OUTCOMES-1:0] image_l4
);

  localparam int LANE_ORDER = 0;
  localparam int LANE_REPORT = 1;
  localparam logic [0:0] ONLY_WAY = '0;

  // IMAGES OF THE LAST ROUND
  account_state_t [LANES-1:0][OUTCOMES-1:0] image_q;
  logic [LANES-1:0][OUTCOMES-1:0] image_writes_q;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] image_index_q;
  logic [LANES-1:0][LANES-1:0] image_same_q;  // image lane, next lane
  logic [LANES-1:0] write_q;
  logic outcome_q;
  logic report_first_q;

  // ARRAY
  logic ram_enable;
  logic ram_write;
  logic [ACCOUNT_INDEX_WIDTH-1:0] ram_address;
  account_state_t ram_write_row;
  account_state_t ram_read_row;
  logic init_in_range;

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

  assign init_in_range = {1'b0, init_row} < (INIT_ROW_WIDTH + 1)'(ACCOUNTS);

  // SLOT MUX
  always_comb begin
    ram_enable = 1'b0;
    ram_write = 1'b0;
    ram_address = '0;
    ram_write_row = '0;
    if (init_active) begin
      ram_enable  = init_in_range;
      ram_write   = 1'b1;
      ram_address = init_row[ACCOUNT_INDEX_WIDTH-1:0];
    end else if (phase[0] || phase[1]) begin
      ram_enable  = read_valid_w2[phase[1]];
      ram_address = read_index_w2[phase[1]];
    end else begin
      ram_enable    = write_q[phase[3]];
      ram_write     = 1'b1;
      ram_address   = image_index_q[phase[3]];
      ram_write_row = image_q[phase[3]][outcome_q];
    end
  end

  // CAPTURE, round W+2
  account_state_t [LANES-1:0] array_row_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (phase[2+lane] && read_valid_w2[lane]) array_row_q[lane] <= ram_read_row;
    end
  end

  // WRITE HISTORY
  logic [LANES-1:0] push_valid;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] push_index;
  logic [LANES-1:0][0:0] push_way;
  logic [LANES-1:0][ACCOUNT_STATE_WIDTH-1:0] push_row;
  logic [LANES-1:0][0:0] history_hit;
  logic [LANES-1:0][0:0][ACCOUNT_STATE_WIDTH-1:0] history_row;

  erd_fwd_history #(
      .INDEX_WIDTH(ACCOUNT_INDEX_WIDTH),
      .ROW_WIDTH  (ACCOUNT_STATE_WIDTH),
      .WAYS_USED  (1),
      .DEPTH      (HISTORY_DEPTH),
      .PORTS      (LANES)
  ) u_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_index  (push_index),
      .push_way    (push_way),
      .push_row    (push_row),
      .lookup_index(lookup_index_w3),
      .lookup_hit  (history_hit),
      .lookup_row  (history_row)
  );

  // MERGE, phase 1 of round W+3
  account_state_t [LANES-1:0] early_row_q;

  always_ff @(posedge clk) begin
    if (phase[1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        early_row_q[lane] <= history_hit[lane][0] ? history_row[lane][0] : array_row_q[lane];
      end
    end
  end

  // The refill of the order's account bucket is made before the loop from this time.
  assign order_bucket_time_w3 = early_row_q[LANE_ORDER].bucket_time;

  // ROUND IMAGES, L3
  logic [LANES-1:0][LANES-1:0] image_same;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int next = 0; next < LANES; next++) begin
        image_same[lane][next] = round_index[lane] == next_index_w3[next];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase[3]) begin
      image_q       <= image;
      image_index_q <= round_index;
      image_same_q  <= image_same;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_writes_q <= '0;
      report_first_q <= 1'b0;
    end else if (phase[3]) begin
      image_writes_q <= image_writes;
      report_first_q <= report_first;
    end
  end

  // RESOLVE, L0
  // Store-to-load forwarding (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3): the younger image of round W+3 on the row, else the older, else the
  // merged history and array row.
  logic decision;
  logic [LANES-1:0] writes_now;
  account_state_t [LANES-1:0] image_now;

  assign decision = decision_l4;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      writes_now[lane] = image_writes_q[lane][decision];
      image_now[lane]  = image_q[lane][decision];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_resolve
    logic from_order;
    logic from_report;

    always_comb begin
      from_order  = writes_now[LANE_ORDER] && image_same_q[LANE_ORDER][lane];
      from_report = writes_now[LANE_REPORT] && image_same_q[LANE_REPORT][lane];
      if (from_order && from_report) begin
        from_order  = report_first_q;
        from_report = !report_first_q;
      end
    end

    always_ff @(posedge clk) begin
      if (phase[0]) begin
        row_l1[lane] <= from_report ? image_now[LANE_REPORT]
                      : from_order ? image_now[LANE_ORDER] : early_row_q[lane];
      end
    end
  end

  // DECISION, L4
  // Both lanes on one row: the later image carries both changes, so the earlier write is dropped.
  // The push and write-back stay apart from erd_table_banks because here a rejected order writes
  // its bucket and the order lane picks its image and write flag by outcome. Sharing would need a
  // second form of that module's order lane. The layout synthesis does not flatten it, so the row
  // selects of both lanes on decision_l4 would be built twice, there and for the resolve.
  logic same_row;
  logic [LANES-1:0] dropped;

  assign same_row = image_index_q[LANE_ORDER] == image_index_q[LANE_REPORT] && writes_now == '1;
  assign dropped[LANE_ORDER] = same_row && !report_first_q;
  assign dropped[LANE_REPORT] = same_row && report_first_q;

  always_comb begin
    logic [1:0] order_slot;
    order_slot = report_first_q ? 2'b10 : 2'b01;
    for (int port = 0; port < LANES; port++) begin
      logic lane;
      lane = !order_slot[port];
      push_valid[port] = phase[0] && writes_now[lane] && !dropped[lane];
      push_index[port] = image_index_q[lane];
      push_way[port] = ONLY_WAY;
      push_row[port] = image_now[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q   <= '0;
      outcome_q <= 1'b0;
    end else if (phase[0]) begin
      write_q   <= writes_now & ~dropped;
      outcome_q <= decision;
    end
  end

  assign image_l4 = image_q;

endmodule
