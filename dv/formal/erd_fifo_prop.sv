module erd_fifo_prop #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  localparam logic [COUNT_WIDTH-1:0] DEPTH_COUNT = COUNT_WIDTH'(DEPTH);

  logic                   push_ready;
  logic                   pop_valid;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] fill_count;
  logic [COUNT_WIDTH-1:0] free_count;

  erd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .fill_count(fill_count),
      .free_count(free_count)
  );

  // RESET
  logic checking;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  ()
  );

  // HANDSHAKE COUNT
  logic push_fire;
  logic pop_fire;
  logic [COUNT_WIDTH-1:0] count_q;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(pop_fire);
  end

  // TRACKED TOKEN
  // The token is the only push of its value since reset, so any other pop of that value is a copy.
  // read_slang drops the anyconst attribute, so the token is a held register with a free initial
  // value, which the solver picks like a constant.
  logic [WIDTH-1:0] token;
  logic token_push;
  logic token_pop;
  logic token_pushed_q;
  logic token_inside_q;
  logic [COUNT_WIDTH-1:0] token_ahead_q;

  assign token_push = push_fire && push_data == token;
  assign token_pop  = pop_fire && token_inside_q && token_ahead_q == '0;

  always_ff @(posedge clk) token <= token;

  always_comb begin
    if (token_pushed_q) assume (!token_push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_pushed_q <= 1'b0;
      token_inside_q <= 1'b0;
      token_ahead_q  <= '0;
    end else begin
      if (token_push) begin
        token_pushed_q <= 1'b1;
        token_inside_q <= 1'b1;
        token_ahead_q  <= count_q - COUNT_WIDTH'(pop_fire);
      end else if (token_pop) begin
        token_inside_q <= 1'b0;
      end else if (pop_fire && token_inside_q) begin
        token_ahead_q <= token_ahead_q - 1'b1;
      end
    end
  end

  // BACKPRESSURE
  logic pop_stalled_q;
  logic [WIDTH-1:0] pop_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_stalled_q <= 1'b0;
    else pop_stalled_q <= pop_valid && !pop_ready;
  end

  always_ff @(posedge clk) pop_data_q <= pop_data;

  // FULL, EMPTY AND COUNTS
  always_comb begin
    if (checking) begin
      ready_exact_a : assert (push_ready == (count_q != DEPTH_COUNT));
      valid_exact_a : assert (pop_valid == (count_q != '0));
      fill_exact_a : assert (fill_count == count_q);
      free_exact_a : assert (free_count == DEPTH_COUNT - count_q);
    end
  end

  // ORDER, LOSS AND DUPLICATION
  always_comb begin
    if (checking) begin
      token_in_order_a : assert (!token_pop || pop_data == token);
      token_once_a : assert (!(pop_fire && pop_data == token) || token_pop);
      token_held_a : assert (!token_inside_q || token_ahead_q < count_q);
    end
  end

  // HOLD UNDER BACKPRESSURE
  always_comb begin
    if (checking && pop_stalled_q) begin
      stall_valid_a : assert (pop_valid);
      stall_data_a : assert (pop_data == pop_data_q);
    end
  end

endmodule
