module erd_booth_mul_tb;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int SEED = 4242;
  localparam int PRODUCTS = 20000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESET_CYCLE = 6000;
  localparam int RESET_LENGTH = 3;
  localparam int REPORT_LIMIT = 8;

  // MULTIPLIER CONFIGURATIONS
  localparam int MULTIPLIERS = 12;
  localparam int MULTIPLIER_A_WIDTH[MULTIPLIERS] = '{40, 40, 72, 72, 64, 64, 64, 41, 8, 8, 9, 13};
  localparam int MULTIPLIER_B_WIDTH[MULTIPLIERS] = '{32, 32, 24, 24, 32, 32, 24, 40, 8, 8, 7, 11};
  localparam bit MULTIPLIER_A_SIGNED[MULTIPLIERS] = '{1, 1, 0, 0, 0, 0, 0, 0, 1, 1, 0, 1};
  localparam bit MULTIPLIER_B_SIGNED[MULTIPLIERS] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1};
  localparam int MULTIPLIER_STAGES[MULTIPLIERS] = '{3, 4, 4, 3, 4, 3, 3, 3, 3, 4, 3, 4};
  localparam bit MULTIPLIER_EXHAUSTIVE[MULTIPLIERS] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0};

  // TREE, ADDER AND RECODER CONFIGURATIONS
  localparam int TREES = 10;
  localparam int TREE_ROWS[TREES] = '{1, 2, 3, 4, 5, 7, 13, 17, 20, 30};
  localparam int TREE_WIDTH[TREES] = '{8, 16, 96, 96, 2, 33, 96, 96, 100, 64};
  localparam int TREE_VECTORS = 3000;

  // Booth rows at a wider product width merged with accumulator rows in one tree
  localparam int FUSED = 4;
  localparam int FUSED_A_WIDTH[FUSED] = '{40, 24, 8, 48};
  localparam int FUSED_B_WIDTH[FUSED] = '{32, 15, 8, 32};
  localparam bit FUSED_A_SIGNED[FUSED] = '{1, 0, 1, 0};
  localparam bit FUSED_B_SIGNED[FUSED] = '{0, 1, 1, 0};
  localparam int FUSED_PRODUCT_WIDTH[FUSED] = '{96, 96, 21, 96};
  localparam int FUSED_EXTRA_ROWS[FUSED] = '{2, 2, 1, 3};
  localparam int FUSED_VECTORS = 4000;

  localparam int ADDERS = 7;
  localparam int ADDER_WIDTH[ADDERS] = '{2, 3, 8, 31, 64, 96, 97};
  localparam int ADDER_VECTORS = 5000;

  localparam int RECODERS = 6;
  localparam int RECODER_WIDTH[RECODERS] = '{3, 7, 8, 8, 24, 32};
  localparam bit RECODER_SIGNED[RECODERS] = '{1, 0, 1, 0, 0, 1};
  localparam int RECODER_VECTORS = 4096;

  // Two dependent products per four-cycle window, as the notional unit runs them
  localparam int CHAINS = 3;
  localparam int CHAIN_A_WIDTH[CHAINS] = '{64, 41, 33};
  localparam int CHAIN_B_WIDTH[CHAINS] = '{32, 40, 32};
  localparam int CHAIN_SHIFT[CHAINS] = '{0, 40, 32};
  localparam int CHAIN_WINDOWS = 3000;
  localparam int CHAIN_STAGES = 3;

  localparam int CORNERS = 10;
  localparam int WIDE = 128;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  int unsigned multiplier_passed[MULTIPLIERS];
  int unsigned multiplier_failed[MULTIPLIERS];
  bit multiplier_done[MULTIPLIERS];
  int unsigned tree_passed[TREES];
  int unsigned tree_failed[TREES];
  bit tree_done[TREES];
  int unsigned fused_passed[FUSED];
  int unsigned fused_failed[FUSED];
  bit fused_done[FUSED];
  int unsigned adder_passed[ADDERS];
  int unsigned adder_failed[ADDERS];
  bit adder_done[ADDERS];
  int unsigned recoder_passed[RECODERS];
  int unsigned recoder_failed[RECODERS];
  bit recoder_done[RECODERS];
  int unsigned chain_passed[CHAINS];
  int unsigned chain_failed[CHAINS];
  bit chain_done[CHAINS];

  // CLOCK AND CYCLE COUNT
  initial clk = 1'b0;
  always #(CLOCK_HALF_PERIOD) clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // SHARED STIMULUS HELPERS
  function automatic logic [WIDE-1:0] random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Corner operands of a given width, truncated by the caller
  function automatic logic [WIDE-1:0] corner(int index, int width);
    logic [WIDE-1:0] top;
    top = WIDE'(1) << (width - 1);
    case (index)
      0: return '0;
      1: return WIDE'(1);
      2: return '1;
      3: return top;
      4: return top - 1;
      5: return {(WIDE / 2) {2'b01}};
      6: return {(WIDE / 2) {2'b10}};
      7: return WIDE'(2);
      8: return ~WIDE'(1);
      default: return WIDE'(3);
    endcase
  endfunction

  // Random operand, often short or with a long run of leading ones
  function automatic logic [WIDE-1:0] random_operand(int width);
    logic [WIDE-1:0] bits;
    int unsigned shift;
    int unsigned kind;
    bits  = random_wide();
    shift = $urandom_range(width - 1);
    kind  = $urandom_range(7);
    case (kind)
      0: return bits >> (WIDE - width + shift);
      1: return ~(bits >> (WIDE - width + shift));
      2: return corner($urandom_range(CORNERS - 1), width);
      default: return bits;
    endcase
  endfunction

  // PIPELINED MULTIPLIERS
  for (genvar config_index = 0; config_index < MULTIPLIERS; config_index++) begin : g_multiplier
    localparam int A_WIDTH = MULTIPLIER_A_WIDTH[config_index];
    localparam int B_WIDTH = MULTIPLIER_B_WIDTH[config_index];
    localparam bit A_SIGNED = MULTIPLIER_A_SIGNED[config_index];
    localparam bit B_SIGNED = MULTIPLIER_B_SIGNED[config_index];
    localparam int STAGES = MULTIPLIER_STAGES[config_index];
    localparam int PRODUCT_WIDTH = A_WIDTH + B_WIDTH;

    typedef struct {
      logic [PRODUCT_WIDTH-1:0] product;
      logic [A_WIDTH-1:0]       a;
      logic [B_WIDTH-1:0]       b;
      int unsigned              cycle;
    } expected_t;

    logic                            in_valid;
    logic        [      A_WIDTH-1:0] in_a;
    logic        [      B_WIDTH-1:0] in_b;
    logic                            out_valid;
    logic        [PRODUCT_WIDTH-1:0] out_product;

    expected_t                       expected    [$];
    expected_t                       lost        [$];
    int unsigned                     lost_total;
    int unsigned                     accepted;
    int unsigned                     passed;
    int unsigned                     failed;
    bit                              done;

    erd_booth_mul #(
        .A_WIDTH (A_WIDTH),
        .B_WIDTH (B_WIDTH),
        .A_SIGNED(A_SIGNED),
        .B_SIGNED(B_SIGNED),
        .STAGES  (STAGES)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_valid),
        .in_a       (in_a),
        .in_b       (in_b),
        .out_valid  (out_valid),
        .out_product(out_product)
    );

    // Reference product from the language multiply on operands two bits wider than the product
    function automatic logic [PRODUCT_WIDTH-1:0] reference(logic [A_WIDTH-1:0] a,
                                                           logic [B_WIDTH-1:0] b);
      logic signed [PRODUCT_WIDTH+1:0] a_wide;
      logic signed [PRODUCT_WIDTH+1:0] b_wide;
      if (A_SIGNED) a_wide = (PRODUCT_WIDTH + 2)'($signed(a));
      else a_wide = (PRODUCT_WIDTH + 2)'($signed({1'b0, a}));
      if (B_SIGNED) b_wide = (PRODUCT_WIDTH + 2)'($signed(b));
      else b_wide = (PRODUCT_WIDTH + 2)'($signed({1'b0, b}));
      return PRODUCT_WIDTH'(a_wide * b_wide);
    endfunction

    function automatic void fail(string message);
      failed++;
      if (failed <= REPORT_LIMIT) $display("ERROR multiplier%0d %0s", config_index, message);
    endfunction

    // One operand pair, offered again while reset holds the pipeline
    task automatic issue(logic [A_WIDTH-1:0] a, logic [B_WIDTH-1:0] b);
      bit taken;
      do begin
        in_valid = 1'b1;
        in_a = a;
        in_b = b;
        @(posedge clk);
        taken = rst_n;
        @(negedge clk);
      end while (!taken);
      in_valid = 1'b0;
    endtask

    task automatic idle(int cycles);
      repeat (cycles) begin
        in_valid = 1'b0;
        in_a = A_WIDTH'(random_wide());
        in_b = B_WIDTH'(random_wide());
        @(negedge clk);
      end
    endtask

    // INPUT MONITOR
    initial begin
      forever begin
        @(posedge clk);
        if (rst_n && in_valid) begin
          expected.push_back('{reference(in_a, in_b), in_a, in_b, cycle});
          accepted++;
        end
      end
    end

    // Products in flight are lost when reset is asserted, and their operands are offered again.
    initial begin
      forever begin
        @(negedge rst_n);
        lost_total += expected.size();
        while (expected.size() != 0) lost.push_back(expected.pop_front());
      end
    end

    // OUTPUT CHECK
    initial begin
      expected_t head;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          if (out_valid) fail("out_valid asserted during reset");
        end else if (out_valid) begin
          if (expected.size() == 0) begin
            fail($sformatf("unexpected product %h at cycle %0d", out_product, cycle));
          end else begin
            head = expected.pop_front();
            if (out_product !== head.product) begin
              fail($sformatf(
                   "a=%h b=%h gives %h, expected %h", head.a, head.b, out_product, head.product));
            end else if (cycle - head.cycle != STAGES) begin
              fail($sformatf("a=%h b=%h took %0d cycles", head.a, head.b, cycle - head.cycle));
            end else begin
              passed++;
            end
          end
        end
      end
    end

    // STIMULUS
    initial begin
      int unsigned burst;
      process::self().srandom(SEED + config_index);
      in_valid = 1'b0;
      in_a = '0;
      in_b = '0;
      accepted = 0;
      lost_total = 0;
      passed = 0;
      failed = 0;
      done = 1'b0;
      wait (rst_n === 1'b1);
      @(negedge clk);

      if (MULTIPLIER_EXHAUSTIVE[config_index]) begin
        for (int a = 0; a < 2 ** A_WIDTH; a++) begin
          for (int b = 0; b < 2 ** B_WIDTH; b++) begin
            issue(A_WIDTH'(a), B_WIDTH'(b));
            if ($urandom_range(7) == 0) idle($urandom_range(1, 3));
          end
        end
      end else begin
        for (int a = 0; a < CORNERS; a++) begin
          for (int b = 0; b < CORNERS; b++) begin
            issue(A_WIDTH'(corner(a, A_WIDTH)), B_WIDTH'(corner(b, B_WIDTH)));
          end
        end
        while (accepted < PRODUCTS) begin
          burst = $urandom_range(1, 40);
          repeat (burst) begin
            issue(A_WIDTH'(random_operand(A_WIDTH)), B_WIDTH'(random_operand(B_WIDTH)));
          end
          idle($urandom_range(0, 5));
        end
      end

      while (lost.size() != 0) begin
        expected_t retry;
        retry = lost.pop_front();
        issue(retry.a, retry.b);
      end

      idle(STAGES + 2);
      if (expected.size() != 0) fail($sformatf("%0d products never left", expected.size()));
      if (passed != accepted - lost_total) fail($sformatf("%0d products checked", passed));
      if (MULTIPLIER_EXHAUSTIVE[config_index] && passed != 2 ** (A_WIDTH + B_WIDTH)) begin
        fail($sformatf("exhaustive run checked %0d products", passed));
      end
      if (passed < PRODUCTS) fail($sformatf("only %0d products checked", passed));
      done = 1'b1;
    end

    assign multiplier_passed[config_index] = passed;
    assign multiplier_failed[config_index] = failed;
    assign multiplier_done[config_index]   = done;
  end

  // PRODUCT CHAINS
  for (genvar config_index = 0; config_index < CHAINS; config_index++) begin : g_chain
    localparam int A_WIDTH = CHAIN_A_WIDTH[config_index];
    localparam int B_WIDTH = CHAIN_B_WIDTH[config_index];
    localparam int SHIFT = CHAIN_SHIFT[config_index];
    localparam int PRODUCT_WIDTH = A_WIDTH + B_WIDTH;

    typedef struct {
      logic [PRODUCT_WIDTH-1:0] product;
      int unsigned              cycle;
    } expected_t;

    logic        [              1:0] phase_q;
    logic        [      A_WIDTH-1:0] first_a;
    logic        [      B_WIDTH-1:0] first_b;
    logic        [      B_WIDTH-1:0] second_b;
    logic        [      A_WIDTH-1:0] single_a;
    logic        [      B_WIDTH-1:0] single_b;
    logic                            product_valid;
    logic        [PRODUCT_WIDTH-1:0] product;

    expected_t                       expected      [$];
    logic        [PRODUCT_WIDTH-1:0] first_product;
    int unsigned                     first_cycle;
    bit                              first_seen;
    int unsigned                     windows;
    int unsigned                     passed;
    int unsigned                     failed;
    bit                              done;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) phase_q <= '0;
      else phase_q <= phase_q + 1'b1;
    end

    erd_product_chain #(
        .A_WIDTH    (A_WIDTH),
        .B_WIDTH    (B_WIDTH),
        .CARRY_SHIFT(SHIFT),
        .STAGES     (CHAIN_STAGES)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .first_issue  (phase_q == 2'd1),
        .first_a      (first_a),
        .first_b      (first_b),
        .second_slot  (phase_q == 2'd0),
        .second_b     (second_b),
        .single_issue (phase_q == 2'd2),
        .single_a     (single_a),
        .single_b     (single_b),
        .product_valid(product_valid),
        .product      (product)
    );

    function automatic logic [PRODUCT_WIDTH-1:0] reference(logic [A_WIDTH-1:0] a,
                                                           logic [B_WIDTH-1:0] b);
      return PRODUCT_WIDTH'(a) * PRODUCT_WIDTH'(b);
    endfunction

    function automatic void fail(string message);
      failed++;
      if (failed <= REPORT_LIMIT) $display("ERROR chain%0d %0s", config_index, message);
    endfunction

    // SCHEDULE MONITOR
    // The second product is issued only when a first product was issued three cycles earlier
    // since the last reset.
    initial begin
      logic [A_WIDTH-1:0] carried;
      first_seen = 1'b0;
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          expected.delete();
          first_seen = 1'b0;
        end else begin
          case (phase_q)
            2'd0: begin
              if (first_seen && cycle - first_cycle == CHAIN_STAGES) begin
                carried = A_WIDTH'(first_product >> SHIFT);
                expected.push_back('{reference(carried, second_b), cycle + CHAIN_STAGES});
              end
            end
            2'd1: begin
              first_product = reference(first_a, first_b);
              first_cycle = cycle;
              first_seen = 1'b1;
              expected.push_back('{first_product, cycle + CHAIN_STAGES});
            end
            2'd2: expected.push_back('{reference(single_a, single_b), cycle + CHAIN_STAGES});
            default: ;
          endcase
        end
      end
    end

    // OUTPUT CHECK
    initial begin
      expected_t head;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          if (product_valid) fail("product_valid asserted during reset");
        end else if (product_valid) begin
          if (expected.size() == 0) begin
            fail($sformatf("unexpected product %h at cycle %0d", product, cycle));
          end else begin
            head = expected.pop_front();
            if (product !== head.product) begin
              fail($sformatf("cycle %0d gives %h, expected %h", cycle, product, head.product));
            end else if (cycle != head.cycle) begin
              fail($sformatf("product %h at cycle %0d, expected %0d", product, cycle, head.cycle));
            end else begin
              passed++;
            end
          end
        end else if (expected.size() != 0 && expected[0].cycle == cycle) begin
          fail($sformatf("no product at cycle %0d", cycle));
          void'(expected.pop_front());
        end
      end
    end

    // STIMULUS
    // Operands change in phase 1, after the second product of the window has taken second_b.
    initial begin
      process::self().srandom(SEED + 400 + config_index);
      passed = 0;
      failed = 0;
      done = 1'b0;
      windows = 0;
      first_a = '0;
      first_b = '0;
      second_b = '0;
      single_a = '0;
      single_b = '0;
      wait (rst_n === 1'b1);
      while (windows < CHAIN_WINDOWS) begin
        @(negedge clk);
        if (rst_n && phase_q == 2'd1) begin
          first_a  = A_WIDTH'(random_operand(A_WIDTH));
          first_b  = B_WIDTH'(random_operand(B_WIDTH));
          second_b = B_WIDTH'(random_operand(B_WIDTH));
          single_a = A_WIDTH'(random_operand(A_WIDTH));
          single_b = B_WIDTH'(random_operand(B_WIDTH));
          windows++;
        end
      end
      repeat (2 * CHAIN_STAGES + 4) @(negedge clk);
      if (passed < 2 * CHAIN_WINDOWS) fail($sformatf("only %0d products checked", passed));
      done = 1'b1;
    end

    assign chain_passed[config_index] = passed;
    assign chain_failed[config_index] = failed;
    assign chain_done[config_index]   = done;
  end

  // STANDALONE CARRY-SAVE TREES
  for (genvar config_index = 0; config_index < TREES; config_index++) begin : g_tree
    localparam int ROWS = TREE_ROWS[config_index];
    localparam int WIDTH = TREE_WIDTH[config_index];

    logic        [WIDTH-1:0] rows   [ROWS];
    logic        [WIDTH-1:0] sum;
    logic        [WIDTH-1:0] carry;
    int unsigned             passed;
    int unsigned             failed;
    bit                      done;

    erd_dadda_tree #(
        .ROWS (ROWS),
        .WIDTH(WIDTH)
    ) u_dut (
        .rows (rows),
        .sum  (sum),
        .carry(carry)
    );

    task automatic check();
      logic [WIDTH-1:0] total;
      #1;
      total = '0;
      for (int row = 0; row < ROWS; row++) total += rows[row];
      if (WIDTH'(sum + carry) === total) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR tree%0d sum %h carry %h expected %h", config_index, sum, carry, total);
        end
      end
    endtask

    initial begin
      process::self().srandom(SEED + 100 + config_index);
      passed = 0;
      failed = 0;
      done   = 1'b0;

      for (int pattern = 0; pattern < CORNERS; pattern++) begin
        for (int row = 0; row < ROWS; row++) rows[row] = WIDTH'(corner(pattern, WIDTH));
        check();
      end
      for (int vector = 0; vector < TREE_VECTORS; vector++) begin
        for (int row = 0; row < ROWS; row++) rows[row] = WIDTH'(random_operand(WIDTH));
        check();
      end
      done = 1'b1;
    end

    assign tree_passed[config_index] = passed;
    assign tree_failed[config_index] = failed;
    assign tree_done[config_index]   = done;
  end

  // BOOTH ROWS WITH ACCUMULATOR ROWS
  for (genvar config_index = 0; config_index < FUSED; config_index++) begin : g_fused
    localparam int A_WIDTH = FUSED_A_WIDTH[config_index];
    localparam int B_WIDTH = FUSED_B_WIDTH[config_index];
    localparam bit A_SIGNED = FUSED_A_SIGNED[config_index];
    localparam bit B_SIGNED = FUSED_B_SIGNED[config_index];
    localparam int WIDTH = FUSED_PRODUCT_WIDTH[config_index];
    localparam int EXTRA = FUSED_EXTRA_ROWS[config_index];
    localparam int DIGITS = B_SIGNED ? (B_WIDTH + 1) / 2 : B_WIDTH / 2 + 1;
    localparam int BOOTH_ROWS = DIGITS + (B_SIGNED ? 1 : 0);

    logic [A_WIDTH-1:0] a;
    logic [B_WIDTH-1:0] b;
    logic [WIDTH-1:0] accumulator[EXTRA];
    logic [DIGITS-1:0][2:0] digits;
    logic [WIDTH-1:0] booth_rows[BOOTH_ROWS];
    logic [WIDTH-1:0] rows[BOOTH_ROWS+EXTRA];
    logic [WIDTH-1:0] sum;
    logic [WIDTH-1:0] carry;
    int unsigned passed;
    int unsigned failed;
    bit done;

    erd_booth_recode #(
        .WIDTH (B_WIDTH),
        .SIGNED(B_SIGNED)
    ) u_recode (
        .multiplier(b),
        .digits    (digits)
    );

    erd_booth_pp #(
        .A_WIDTH      (A_WIDTH),
        .A_SIGNED     (A_SIGNED),
        .B_WIDTH      (B_WIDTH),
        .B_SIGNED     (B_SIGNED),
        .PRODUCT_WIDTH(WIDTH)
    ) u_pp (
        .digits      (digits),
        .multiplicand(a),
        .rows        (booth_rows)
    );

    for (genvar row = 0; row < BOOTH_ROWS; row++) begin : g_booth_row
      assign rows[row] = booth_rows[row];
    end
    for (genvar row = 0; row < EXTRA; row++) begin : g_extra_row
      assign rows[BOOTH_ROWS+row] = accumulator[row];
    end

    erd_dadda_tree #(
        .ROWS (BOOTH_ROWS + EXTRA),
        .WIDTH(WIDTH)
    ) u_tree (
        .rows (rows),
        .sum  (sum),
        .carry(carry)
    );

    task automatic check();
      logic signed [WIDTH+1:0] a_wide;
      logic signed [WIDTH+1:0] b_wide;
      logic [WIDTH-1:0] total;
      #1;
      if (A_SIGNED) a_wide = (WIDTH + 2)'($signed(a));
      else a_wide = (WIDTH + 2)'($signed({1'b0, a}));
      if (B_SIGNED) b_wide = (WIDTH + 2)'($signed(b));
      else b_wide = (WIDTH + 2)'($signed({1'b0, b}));
      total = WIDTH'(a_wide * b_wide);
      for (int row = 0; row < EXTRA; row++) total += accumulator[row];
      if (WIDTH'(sum + carry) === total) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR fused%0d a %h b %h gives %h expected %h", config_index, a, b,
                   WIDTH'(sum + carry), total);
        end
      end
    endtask

    initial begin
      process::self().srandom(SEED + 400 + config_index);
      passed = 0;
      failed = 0;
      done   = 1'b0;

      for (int left = 0; left < CORNERS; left++) begin
        for (int right = 0; right < CORNERS; right++) begin
          a = A_WIDTH'(corner(left, A_WIDTH));
          b = B_WIDTH'(corner(right, B_WIDTH));
          for (int row = 0; row < EXTRA; row++) accumulator[row] = WIDTH'(corner(left, WIDTH));
          check();
        end
      end
      for (int vector = 0; vector < FUSED_VECTORS; vector++) begin
        a = A_WIDTH'(random_operand(A_WIDTH));
        b = B_WIDTH'(random_operand(B_WIDTH));
        for (int row = 0; row < EXTRA; row++) accumulator[row] = WIDTH'(random_operand(WIDTH));
        check();
      end
      done = 1'b1;
    end

    assign fused_passed[config_index] = passed;
    assign fused_failed[config_index] = failed;
    assign fused_done[config_index]   = done;
  end

  // STANDALONE PREFIX ADDERS
  for (genvar config_index = 0; config_index < ADDERS; config_index++) begin : g_adder
    localparam int WIDTH = ADDER_WIDTH[config_index];

    logic        [WIDTH-1:0] a;
    logic        [WIDTH-1:0] b;
    logic                    carry_in;
    logic        [WIDTH-1:0] sum;
    logic                    carry_out;
    int unsigned             passed;
    int unsigned             failed;
    bit                      done;

    erd_prefix_add #(
        .WIDTH(WIDTH)
    ) u_dut (
        .a        (a),
        .b        (b),
        .carry_in (carry_in),
        .sum      (sum),
        .carry_out(carry_out)
    );

    task automatic check();
      logic [WIDTH:0] total;
      #1;
      total = {1'b0, a} + {1'b0, b} + (WIDTH + 1)'(carry_in);
      if ({carry_out, sum} === total) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR adder%0d a %h b %h cin %b gives %b %h expected %h", config_index, a, b,
                   carry_in, carry_out, sum, total);
        end
      end
    endtask

    initial begin
      process::self().srandom(SEED + 200 + config_index);
      passed = 0;
      failed = 0;
      done   = 1'b0;

      for (int left = 0; left < CORNERS; left++) begin
        for (int right = 0; right < CORNERS; right++) begin
          for (int carry = 0; carry < 2; carry++) begin
            a = WIDTH'(corner(left, WIDTH));
            b = WIDTH'(corner(right, WIDTH));
            carry_in = carry[0];
            check();
          end
        end
      end

      // Full propagate chains with the carry in rippling to the top
      for (int vector = 0; vector < CORNERS * 4; vector++) begin
        a = WIDTH'(random_wide());
        b = ~a;
        carry_in = vector[0];
        check();
      end

      for (int vector = 0; vector < ADDER_VECTORS; vector++) begin
        a = WIDTH'(random_operand(WIDTH));
        b = WIDTH'(random_operand(WIDTH));
        carry_in = 1'($urandom);
        check();
      end
      done = 1'b1;
    end

    assign adder_passed[config_index] = passed;
    assign adder_failed[config_index] = failed;
    assign adder_done[config_index]   = done;
  end

  // STANDALONE RECODERS
  for (genvar config_index = 0; config_index < RECODERS; config_index++) begin : g_recoder
    localparam int WIDTH = RECODER_WIDTH[config_index];
    localparam bit SIGNED = RECODER_SIGNED[config_index];
    localparam int DIGITS = SIGNED ? (WIDTH + 1) / 2 : WIDTH / 2 + 1;

    logic        [ WIDTH-1:0]      multiplier;
    logic        [DIGITS-1:0][2:0] digits;
    int unsigned                   passed;
    int unsigned                   failed;
    bit                            done;

    erd_booth_recode #(
        .WIDTH (WIDTH),
        .SIGNED(SIGNED)
    ) u_dut (
        .multiplier(multiplier),
        .digits    (digits)
    );

    // Digits are {negate, two, one}, weighted by 4 per position, with zero as 3'b000 only.
    task automatic check();
      longint value;
      longint weight;
      longint expected;
      bit     legal;
      #1;
      value  = 0;
      weight = 1;
      legal  = 1'b1;
      for (int digit = 0; digit < DIGITS; digit++) begin
        if (digits[digit][1] && digits[digit][0]) legal = 1'b0;
        if (digits[digit][2] && !digits[digit][1] && !digits[digit][0]) legal = 1'b0;
        value += (digits[digit][2] ? -weight : weight) * (digits[digit][1] ? 2 : longint'(digits[digit][0]));
        weight *= 4;
      end
      if (SIGNED) expected = longint'($signed(multiplier));
      else expected = longint'(multiplier);
      if (legal && value == expected) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR recoder%0d multiplier %h digits %b", config_index, multiplier, digits);
        end
      end
    endtask

    initial begin
      process::self().srandom(SEED + 300 + config_index);
      passed = 0;
      failed = 0;
      done   = 1'b0;
      if (WIDTH <= 12) begin
        for (int value = 0; value < 2 ** WIDTH; value++) begin
          multiplier = WIDTH'(value);
          check();
        end
      end else begin
        for (int index = 0; index < CORNERS; index++) begin
          multiplier = WIDTH'(corner(index, WIDTH));
          check();
        end
        for (int vector = 0; vector < RECODER_VECTORS; vector++) begin
          multiplier = WIDTH'(random_operand(WIDTH));
          check();
        end
      end
      done = 1'b1;
    end

    assign recoder_passed[config_index] = passed;
    assign recoder_failed[config_index] = failed;
    assign recoder_done[config_index]   = done;
  end

  // RESET, MID-TRAFFIC RESET AND SUMMARY
  function automatic bit all_done();
    for (int index = 0; index < MULTIPLIERS; index++) if (!multiplier_done[index]) return 1'b0;
    for (int index = 0; index < TREES; index++) if (!tree_done[index]) return 1'b0;
    for (int index = 0; index < FUSED; index++) if (!fused_done[index]) return 1'b0;
    for (int index = 0; index < ADDERS; index++) if (!adder_done[index]) return 1'b0;
    for (int index = 0; index < RECODERS; index++) if (!recoder_done[index]) return 1'b0;
    for (int index = 0; index < CHAINS; index++) if (!chain_done[index]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    int unsigned passed;
    int unsigned failed;

    // Reset edges fall inside the low clock phase, away from the stimulus edge.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #1 rst_n = 1'b1;

    wait (cycle == RESET_CYCLE);
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (RESET_LENGTH) @(negedge clk);
    #1 rst_n = 1'b1;

    while (!all_done() && cycle < WATCHDOG_CYCLES) @(negedge clk);

    passed = 0;
    failed = all_done() ? 0 : 1;
    if (failed != 0) $display("ERROR watchdog expired at cycle %0d", cycle);
    for (int index = 0; index < MULTIPLIERS; index++) begin
      passed += multiplier_passed[index];
      failed += multiplier_failed[index];
    end
    for (int index = 0; index < TREES; index++) begin
      passed += tree_passed[index];
      failed += tree_failed[index];
    end
    for (int index = 0; index < FUSED; index++) begin
      passed += fused_passed[index];
      failed += fused_failed[index];
    end
    for (int index = 0; index < ADDERS; index++) begin
      passed += adder_passed[index];
      failed += adder_failed[index];
    end
    for (int index = 0; index < RECODERS; index++) begin
      passed += recoder_passed[index];
      failed += recoder_failed[index];
    end
    for (int index = 0; index < CHAINS; index++) begin
      passed += chain_passed[index];
      failed += chain_failed[index];
    end

    $display("booth: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "booth unit test failed");
    $finish;
  end

endmodule
