// Tag CAM of one staging bank, filled in slot order and emptied by the drainer.
module erd_staging_bank #(
    parameter int unsigned ROWS = 64,
    parameter int unsigned KEY_WIDTH = 16,
    parameter int unsigned LOOKUPS = 2,
    localparam int unsigned SLOT_WIDTH = $clog2(ROWS),
    localparam int unsigned COUNT_WIDTH = SLOT_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    // LOOKUP
    input  logic [LOOKUPS-1:0][KEY_WIDTH-1:0] lookup_key,
    output logic [LOOKUPS-1:0][     ROWS-1:0] lookup_match_q, // one-hot or zero, a cycle later

    // FILL
    input logic                 insert_valid,  // key goes to slot fill_count
    input logic [KEY_WIDTH-1:0] insert_key,
    input logic                 clear,

    // DRAIN
    input  logic [SLOT_WIDTH-1:0] read_slot,
    output logic [ KEY_WIDTH-1:0] read_key,
    input  logic                  remove_valid,
    input  logic [SLOT_WIDTH-1:0] remove_slot,

    output logic [COUNT_WIDTH-1:0] fill_count
);

  logic [       ROWS-1:0]                valid_q;
  logic [       ROWS-1:0][KEY_WIDTH-1:0] key_q;
  logic [COUNT_WIDTH-1:0]                fill_count_q;
  logic [ SLOT_WIDTH-1:0]                insert_slot;

  assign insert_slot = fill_count_q[SLOT_WIDTH-1:0];
  assign fill_count  = fill_count_q;

  // FILL AND REMOVE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      fill_count_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
      fill_count_q <= '0;
    end else begin
      if (insert_valid) begin
        valid_q[insert_slot] <= 1'b1;
        fill_count_q <= fill_count_q + 1'b1;
      end
      if (remove_valid) valid_q[remove_slot] <= 1'b0;
    end
  end

  // Keys are compared only under their valid bit.
  always_ff @(posedge clk) begin
    if (insert_valid) key_q[insert_slot] <= insert_key;
  end

  assign read_key = key_q[read_slot];

  // LOOKUP
  // A key is inserted only when it misses, so at most one slot matches. The match is registered
  // and the owner turns it into a slot in the next cycle, because compare and select do not fit
  // one cycle together.
  logic [LOOKUPS-1:0][ROWS-1:0] match;

  always_comb begin
    for (int port = 0; port < LOOKUPS; port++) begin
      for (int slot = 0; slot < ROWS; slot++) begin
        match[port][slot] = valid_q[slot] && key_q[slot] == lookup_key[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_match_q <= '0;
    else lookup_match_q <= match;
  end

endmodule
