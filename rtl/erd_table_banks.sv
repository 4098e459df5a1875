// Ways of a set-associative state table, their write history and the round's write-back.
module erd_table_banks
  import erd_pkg::*;
#(
    parameter int DEPTH = OPEN_SETS,
    parameter int WAYS_USED = WAYS,
    parameter int WIDTH = ORDER_ENTRY_WIDTH,
    localparam int LANES = 2,
    localparam int OUTCOMES = 2,
    localparam int SET_WIDTH = $clog2(DEPTH),
    localparam int WAY_SELECT_WIDTH = WAYS_USED > 1 ? $clog2(WAYS_USED) : 1
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input logic [PHASES-1:0] phase,  // phase 3 is the last arm of the slot mux
    // verilator lint_on UNUSEDSIGNAL

    input logic                      init_active,
    input logic [INIT_ROW_WIDTH-1:0] init_row,

    // ROUND W+2 READ
    input  logic [    LANES-1:0]                read_valid_w2,
    input  logic [    LANES-1:0][SET_WIDTH-1:0] read_set_w2,
    output logic [WAYS_USED-1:0][    WIDTH-1:0] read_row,       // two cycles after the request

    // ROUND W+3 LOOKUP
    input  logic [LANES-1:0][SET_WIDTH-1:0]            lookup_set_w3,
    output logic [LANES-1:0][WAYS_USED-1:0]            history_hit,
    output logic [LANES-1:0][WAYS_USED-1:0][WIDTH-1:0] history_row,

    // IMAGES OF THE LAST ROUND
    input logic [           WIDTH-1:0]                       order_image,
    input logic                                              order_writes,
    input logic [WAY_SELECT_WIDTH-1:0]                       order_way,
    input logic [       SET_WIDTH-1:0]                       order_set,
    input logic [        OUTCOMES-1:0][           WIDTH-1:0] report_image,
    input logic [        OUTCOMES-1:0]                       report_writes,
    input logic [        OUTCOMES-1:0][WAY_SELECT_WIDTH-1:0] report_way,
    input logic [       SET_WIDTH-1:0]                       report_set,
    input logic                                              report_first,
    input logic                                              same_set,

    // DECISION, L4
    input  logic decision_l4,
    output logic report_writes_l4,
    output logic report_outcome_l5
);

  // WAY BANKS
  logic [WAYS_USED-1:0] bank_enable;
  logic bank_write;
  logic [SET_WIDTH-1:0] bank_address;
  logic [WIDTH-1:0] bank_write_row;
  logic init_in_range;
  logic order_write_q;
  logic report_write_q;
  logic report_outcome_q;

  for (genvar way = 0; way < WAYS_USED; way++) begin : g_bank
    erd_sram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk           (clk),
        .ram_enable    (bank_enable[way]),
        .ram_write     (bank_write),
        .ram_address   (bank_address),
        .ram_write_data(bank_write_row),
        .ram_read_data (read_row[way])
    );
  end

  assign init_in_range = {1'b0, init_row} < (INIT_ROW_WIDTH + 1)'(DEPTH);

  // SLOT MUX
  // Reads at phases 0 and 1 for round W+2, writes of the last round at phases 2 and 3.
  always_comb begin
    bank_enable = '0;
    bank_write = 1'b0;
    bank_address = '0;
    bank_write_row = '0;
    if (init_active) begin
      bank_enable  = {WAYS_USED{init_in_range}};
      bank_write   = 1'b1;
      bank_address = init_row[SET_WIDTH-1:0];
    end else if (phase[0] || phase[1]) begin
      bank_enable  = {WAYS_USED{read_valid_w2[phase[1]]}};
      bank_address = read_set_w2[phase[1]];
    end else if (phase[2]) begin
      bank_enable[order_way] = order_write_q;
      bank_write = 1'b1;
      bank_address = order_set;
      bank_write_row = order_image;
    end else begin
      bank_enable[report_way[report_outcome_q]] = report_write_q;
      bank_write = 1'b1;
      bank_address = report_set;
      bank_write_row = report_image[report_outcome_q];
    end
  end

  // WRITE HISTORY
  logic [LANES-1:0] push_valid;
  logic [LANES-1:0][SET_WIDTH-1:0] push_set;
  logic [LANES-1:0][WAY_SELECT_WIDTH-1:0] push_way;
  logic [LANES-1:0][WIDTH-1:0] push_row;

  erd_fwd_history #(
      .INDEX_WIDTH(SET_WIDTH),
      .ROW_WIDTH  (WIDTH),
      .WAYS_USED  (WAYS_USED),
      .DEPTH      (HISTORY_DEPTH),
      .PORTS      (LANES)
  ) u_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_index  (push_set),
      .push_way    (push_way),
      .push_row    (push_row),
      .lookup_index(lookup_set_w3),
      .lookup_hit  (history_hit),
      .lookup_row  (history_row)
  );

  // DECISION, L4
  // When both events of the round write one way, the later image carries both changes, so the
  // earlier write is dropped and only the later image is pushed.
  logic decision;
  logic order_writes_now;
  logic report_writes_now;
  logic same_way;
  logic order_dropped;
  logic report_dropped;

  assign decision = decision_l4;
  assign order_writes_now = decision && order_writes;
  assign report_writes_now = report_writes[decision];
  assign same_way = same_set && order_way == report_way[decision];
  assign order_dropped = order_writes_now && report_writes_now && same_way && !report_first;
  assign report_dropped = order_writes_now && report_writes_now && same_way && report_first;

  always_comb begin
    logic [1:0] order_slot;
    order_slot = report_first ? 2'b10 : 2'b01;
    push_valid = '0;
    push_set   = '0;
    push_way   = '0;
    push_row   = '0;
    for (int port = 0; port < LANES; port++) begin
      if (order_slot[port]) begin
        push_valid[port] = phase[0] && order_writes_now && !order_dropped;
        push_set[port]   = order_set;
        push_way[port]   = order_way;
        push_row[port]   = order_image;
      end else begin
        push_valid[port] = phase[0] && report_writes_now && !report_dropped;
        push_set[port]   = report_set;
        push_way[port]   = report_way[decision];
        push_row[port]   = report_image[decision];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q    <= 1'b0;
      report_write_q   <= 1'b0;
      report_outcome_q <= 1'b0;
    end else if (phase[0]) begin
      order_write_q    <= order_writes_now && !order_dropped;
      report_write_q   <= report_writes_now && !report_dropped;
      report_outcome_q <= decision;
    end
  end

  assign report_writes_l4  = report_writes_now;
  assign report_outcome_l5 = report_outcome_q;

endmodule
