module erd_wrappers_tb;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int TIMEOUT_CYCLES = 100_000;

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_WIDTH = 20;
  localparam int FIFO_COUNT_WIDTH = $clog2(FIFO_DEPTH) + 1;
  localparam int FIFO_STEPS = 6000;
  localparam int FIFO_PHASE_STEPS = 200;
  localparam int FIFO_RESET_STEP = 3100;
  localparam int FIFO_RESET_CYCLES = 3;
  localparam int FIFO_SEED = 1;

  localparam int SYNC_WIDTH = 4;
  localparam logic [SYNC_WIDTH-1:0] SYNC_RESET_VALUE = 4'b1010;

  typedef struct packed {
    int depth;
    int width;
    int group;  // GROUP_MACROS
  } ram_shape_t;

  // The last four split write data and address into several copies, and most split chip enables.
  localparam int RAM_COUNT = 11;
  localparam ram_shape_t RAM_SHAPE[RAM_COUNT] = '{
      '{depth: 64, width: 24, group: 4},  // flops
      '{depth: 1024, width: 300, group: 4},  // 256x256 tiles 4x2
      '{depth: 4096, width: 100, group: 4},  // 2048x39 tiles 2x3
      '{depth: 600, width: 300, group: 4},  // 256x256 tiles 3x2, partial depth
      '{depth: 2560, width: 200, group: 4},  // 256x256 tiles 10x1
      '{depth: 4096, width: 200, group: 4},  // 2048x39 tiles 2x6
      '{depth: 4096, width: 100, group: 2},  // 2048x39 tiles 2x3
      '{depth: 10240, width: 200, group: 4},  // 2048x39 tiles 5x6
      '{depth: 1024, width: 600, group: 2},  // 256x256 tiles 4x3
      '{depth: 800, width: 700, group: 3},  // 256x256 tiles 4x3, partial depth, one enable copy
      '{depth: 512, width: 300, group: 1}  // 256x256 tiles 2x2
  };
  localparam int RAM_BOUNDARY = 256;  // every tile row of either macro starts at a multiple
  localparam int RAM_STEPS = 4000;
  localparam int RAM_HOT_ROWS = 16;
  localparam int RAM_SEED = 2;
  localparam int RANDOM_BITS = 704;
  localparam int RANDOM_CHUNK = 32;

  localparam int PERCENT = 100;

  logic clk;
  int   passed = 0;
  int   failed = 0;
  int   ram_done = 0;
  bit   fifo_done = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // RESULTS
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s", $time, what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(PERCENT - 1)) < percent;
  endfunction

  function automatic logic [RANDOM_BITS-1:0] random_bits();
    logic [RANDOM_BITS-1:0] bits = '0;
    for (int chunk = 0; chunk < RANDOM_BITS; chunk += RANDOM_CHUNK) begin
      bits = {bits[RANDOM_BITS-RANDOM_CHUNK-1:0], $urandom()};
    end
    return bits;
  endfunction

  // RESET, SYNCHRONIZER AND FIFO
  logic                        async_rst_n;
  logic                        rst_n;
  logic [      SYNC_WIDTH-1:0] async_in = '0;
  logic [      SYNC_WIDTH-1:0] sync_out;
  logic                        push_valid = 1'b0;
  logic                        push_ready;
  logic [      FIFO_WIDTH-1:0] push_data = '0;
  logic                        pop_valid;
  logic                        pop_ready = 1'b0;
  logic [      FIFO_WIDTH-1:0] pop_data;
  logic [FIFO_COUNT_WIDTH-1:0] fill_count;
  logic [FIFO_COUNT_WIDTH-1:0] free_count;

  erd_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(async_rst_n),
      .sync_rst_n (rst_n)
  );

  erd_sync #(
      .WIDTH      (SYNC_WIDTH),
      .RESET_VALUE(SYNC_RESET_VALUE)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  erd_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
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

  // Cycles counted from the falling edge at which async_rst_n was released.
  task automatic check_release(input int cycles_since_release);
    if (cycles_since_release == 1) check(rst_n == 1'b0, "reset held one edge after release");
    if (cycles_since_release == 2) check(rst_n == 1'b1, "reset released two edges after release");
  endtask

  task automatic check_fifo(ref logic [FIFO_WIDTH-1:0] model[$]);
    int size = model.size();
    check(push_ready == (size < FIFO_DEPTH), $sformatf(
          "push_ready %b with %0d held", push_ready, size));
    check(pop_valid == (size != 0), $sformatf("pop_valid %b with %0d held", pop_valid, size));
    check(int'(fill_count) == size, $sformatf("fill_count %0d, expected %0d", fill_count, size));
    check(int'(free_count) == FIFO_DEPTH - size, $sformatf(
          "free_count %0d with %0d held", free_count, size));
    if (size != 0) begin
      check(pop_data == model[0], $sformatf("pop_data %h, expected %h", pop_data, model[0]));
    end
  endtask

  initial begin : fifo_test
    logic [FIFO_WIDTH-1:0] model[$];
    logic [SYNC_WIDTH-1:0] sync_capture;
    logic [SYNC_WIDTH-1:0] sync_stable;
    int push_percent;
    int pop_percent;
    int cycles_since_release;
    int reset_cycles;
    bit push_fire;
    bit pop_fire;

    process::self().srandom(FIFO_SEED);
    sync_capture = SYNC_RESET_VALUE;
    sync_stable = SYNC_RESET_VALUE;
    push_percent = 50;
    pop_percent = 50;
    cycles_since_release = 0;
    reset_cycles = 0;

    // first reset, with a falling edge before the first clock edge
    async_rst_n = 1'b1;
    #1 async_rst_n = 1'b0;
    repeat (FIFO_RESET_CYCLES) @(negedge clk);
    check(rst_n == 1'b0, "reset asserted at start");
    check(sync_out == SYNC_RESET_VALUE, "sync output at reset value");
    check(!pop_valid && fill_count == '0, "fifo empty in reset");
    async_rst_n = 1'b1;

    for (int step = 0; step < FIFO_STEPS; step++) begin
      @(negedge clk);
      cycles_since_release++;
      check_release(cycles_since_release);

      // outputs against the models
      check(sync_out == sync_stable, $sformatf("sync_out %b, expected %b", sync_out, sync_stable));
      check_fifo(model);

      // reset in mid-traffic, with the fifo holding data
      if (step == FIFO_RESET_STEP) begin
        check(model.size() != 0, "fifo holds data when reset starts");
        async_rst_n  = 1'b0;
        reset_cycles = FIFO_RESET_CYCLES;
        #1;
        check(rst_n == 1'b0, "reset asserted asynchronously");
        check(!pop_valid && fill_count == '0, "fifo cleared asynchronously");
        check(sync_out == SYNC_RESET_VALUE, "sync output cleared asynchronously");
        model.delete();
      end else if (reset_cycles != 0) begin
        reset_cycles--;
        if (reset_cycles == 0) begin
          async_rst_n = 1'b1;
          cycles_since_release = 0;
        end
      end

      // traffic mix
      if (step % FIFO_PHASE_STEPS == 0) begin
        case ((step / FIFO_PHASE_STEPS) % 5)
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          3: begin
            push_percent = 60;
            pop_percent  = 50;
          end
          default: begin
            push_percent = 40;
            pop_percent  = 60;
          end
        endcase
      end

      // An access is driven in every cycle, including the first one after reset.
      push_valid = chance(push_percent);
      push_data  = FIFO_WIDTH'(random_bits());
      pop_ready  = chance(pop_percent);
      async_in   = SYNC_WIDTH'($urandom());

      // model step for the coming edge
      if (rst_n) begin
        push_fire = push_valid && model.size() < FIFO_DEPTH;
        pop_fire  = pop_ready && model.size() != 0;
        if (pop_fire) void'(model.pop_front());
        if (push_fire) model.push_back(push_data);
        sync_stable  = sync_capture;
        sync_capture = async_in;
      end else begin
        sync_stable  = SYNC_RESET_VALUE;
        sync_capture = SYNC_RESET_VALUE;
      end
    end

    push_valid = 1'b0;
    pop_ready  = 1'b0;
    fifo_done  = 1'b1;
  end

  // RAM WRAPPER
  typedef struct {
    bit read;
    bit known;  // row written before, so data holds its value
    logic [RANDOM_BITS-1:0] data;
  } ram_expect_t;

  // At each tile row boundary b: write b-1 and b, then reads and writes of both in adjacent cycles.
  localparam int DIRECTED_STEPS = 10;
  localparam bit DIRECTED_WRITE[DIRECTED_STEPS] = '{1, 1, 0, 1, 0, 0, 1, 0, 1, 0};
  localparam bit DIRECTED_UPPER[DIRECTED_STEPS] = '{0, 1, 0, 1, 1, 0, 0, 1, 0, 0};

  for (genvar ram = 0; ram < RAM_COUNT; ram++) begin : g_ram
    localparam int DEPTH = RAM_SHAPE[ram].depth;
    localparam int WIDTH = RAM_SHAPE[ram].width;
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  ram_enable = 1'b0;
    logic                  ram_write = 1'b0;
    logic [ADDR_WIDTH-1:0] ram_address = '0;
    logic [     WIDTH-1:0] ram_write_data = '0;
    logic [     WIDTH-1:0] ram_read_data;

    erd_sram_sp #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .GROUP_MACROS(RAM_SHAPE[ram].group)
    ) u_ram (
        .clk           (clk),
        .ram_enable    (ram_enable),
        .ram_write     (ram_write),
        .ram_address   (ram_address),
        .ram_write_data(ram_write_data),
        .ram_read_data (ram_read_data)
    );

    function automatic logic [ADDR_WIDTH-1:0] random_address();
      return ADDR_WIDTH'($urandom_range(DEPTH - 1));
    endfunction

    initial begin : ram_test
      logic [WIDTH-1:0] model[int];
      logic [ADDR_WIDTH-1:0] hot_rows[RAM_HOT_ROWS];
      logic [ADDR_WIDTH-1:0] directed_address[$];
      bit directed_write[$];
      ram_expect_t in_flight[2];  // requests of the last and the second last cycle
      logic [WIDTH-1:0] expected_data;
      bit expected_known;  // expected_data holds the last read value
      bit last_was_read;
      logic [ADDR_WIDTH-1:0] last_address;
      int boundaries;
      string name;

      process::self().srandom(RAM_SEED + ram);
      expected_data = '0;
      expected_known = 1'b0;
      last_was_read = 1'b0;
      last_address = '0;
      in_flight[0] = '{read: 1'b0, known: 1'b0, data: '0};
      in_flight[1] = in_flight[0];
      name = $sformatf("ram %0dx%0d", DEPTH, WIDTH);

      // directed steps at every tile row boundary, which includes every group boundary
      boundaries = 0;
      for (int boundary = RAM_BOUNDARY; boundary < DEPTH; boundary += RAM_BOUNDARY) begin
        boundaries++;
        for (int step = 0; step < DIRECTED_STEPS; step++) begin
          directed_address.push_back(ADDR_WIDTH'(DIRECTED_UPPER[step] ? boundary : boundary - 1));
          directed_write.push_back(DIRECTED_WRITE[step]);
        end
      end

      foreach (hot_rows[row]) begin
        hot_rows[row] = boundaries != 0 && row % 2 == 0 ?
            ADDR_WIDTH'(RAM_BOUNDARY * (1 + $urandom_range(boundaries - 1)) - row % 4 / 2) :
            random_address();
      end

      for (int step = 0; step < RAM_STEPS; step++) begin
        @(negedge clk);

        // read data of the request two cycles back, or the value held since the last read
        if (in_flight[1].read && in_flight[1].known) begin
          expected_data  = WIDTH'(in_flight[1].data);
          expected_known = 1'b1;
        end else if (in_flight[1].read) begin
          expected_data  = ram_read_data;
          expected_known = 1'b1;
        end
        if (expected_known) begin
          check(ram_read_data == expected_data, $sformatf(
                "%s step %0d read data %h, expected %h", name, step, ram_read_data, expected_data));
        end
        in_flight[1]   = in_flight[0];

        // next request
        ram_write_data = WIDTH'(random_bits());
        if (directed_address.size() != 0) begin
          ram_enable  = 1'b1;
          ram_write   = directed_write.pop_front();
          ram_address = directed_address.pop_front();
        end else if (last_was_read && chance(30)) begin
          ram_enable  = 1'b1;
          ram_write   = 1'b1;
          ram_address = last_address;
        end else begin
          ram_enable  = chance(80);
          ram_write   = chance(50);
          ram_address = chance(50) ? hot_rows[$urandom_range(RAM_HOT_ROWS-1)] : random_address();
        end

        // model step
        last_was_read = ram_enable && !ram_write;
        last_address  = ram_address;
        in_flight[0]  = '{read: last_was_read, known: 1'b0, data: '0};
        if (ram_enable && ram_write) begin
          model[int'(ram_address)] = ram_write_data;
        end else if (ram_enable && model.exists(int'(ram_address))) begin
          in_flight[0].known = 1'b1;
          in_flight[0].data  = RANDOM_BITS'(model[int'(ram_address)]);
        end
      end

      ram_enable = 1'b0;
      ram_done++;
    end
  end

  // END OF TEST
  initial begin
    fork
      wait (fifo_done && ram_done == RAM_COUNT);
      repeat (TIMEOUT_CYCLES) @(posedge clk);
    join_any
    if (!(fifo_done && ram_done == RAM_COUNT)) check(1'b0, "time-out");
    $display("wrappers: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "wrappers unit test failed");
    $finish;
  end

endmodule
