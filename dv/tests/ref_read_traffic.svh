localparam int unsigned REF_READ_INSTRUMENTS = 8;
localparam int unsigned REF_READ_FIXED = 4;  // instruments 0 to 3 get no feed beat

int unsigned ref_reads_checked;
logic [63:0] ref_read_next_id;

// Rows of the fixed instruments keep what start of day wrote. The moving ones are compared with the
// model by the monitor at every TABLE_DATA read.
task automatic ref_read_check(int unsigned instrument, logic [63:0] stamp);
  image_t image;
  image_t expected;
  logic [1:0] resp;
  table_read(TABLE_REF_PRICE, instrument, image, resp);
  if (resp !== RESP_OKAY) begin
    tb_error($sformatf("reference row %0d: READ refused", instrument));
    return;
  end
  ref_reads_checked++;
  if (instrument >= REF_READ_FIXED) return;
  expected = image_t'(make_ref_row(reference_price[instrument], stamp));
  if (image != expected)
    tb_error($sformatf("reference row %0d: READ returned %0h, expected %0h", instrument, image,
                       expected));
endtask

// Orders straddle a collar of three ticks on each side, so a verdict made with another
// instrument's reference (1,200 apart) or with the READ's row flips.
function automatic int ref_read_order();
  order_info_t info;
  info.session = $urandom_range(day_sessions - 1);
  info.account = $urandom_range(day_accounts - 1);
  info.instrument = $urandom_range(REF_READ_INSTRUMENTS - 1);
  info.sell = 1'($urandom);
  info.id = ref_read_next_id;
  info.price = good_price(info.instrument, $urandom_range(10) - 5);
  info.quantity = good_quantity(info.instrument, $urandom_range(3, 1));
  ref_read_next_id++;
  remember(info);
  return send_new(info.session, info.account, info.instrument, info.sell, info.id, info.price,
                  info.quantity);
endfunction

task automatic test_ref_read_traffic();
  instrument_row_t row;
  logic [63:0] stamp[REF_READ_INSTRUMENTS];
  logic signed [PRICE_WIDTH-1:0] tick;
  int unsigned instrument;
  bit reads_done;
  longint unsigned reads_start;
  longint unsigned orders_before;
  longint unsigned windows;

  start_gate();
  start_of_day(REF_READ_INSTRUMENTS, 4, 2);
  set_enable(1'b0);

  // TIGHT COLLARS
  for (int unsigned index = 0; index < REF_READ_INSTRUMENTS; index++) begin
    row = default_instrument(index);
    row.collar_buy = 32'(3 * row.tick_size);
    row.collar_sell = 32'(3 * row.tick_size);
    load_instrument(index, row);
    stamp[index] = tod_ns;
    load_reference(index, PRICE_WIDTH'(1200 * (index + 1)), stamp[index]);
  end
  set_enable(1'b1);
  default_traffic();
  traffic.instruments = REF_READ_INSTRUMENTS;
  ref_read_next_id = 64'd1;
  ref_reads_checked = 0;
  reads_done = 1'b0;

  // ORDERS, REPORTS AND FEED AROUND THE READS
  fork
    while (!reads_done) begin
      while (u_order_source.items.size() > 2) @(posedge clk);
      void'(ref_read_order());
      if ($urandom_range(99) < 80) void'(random_report(1));
      if ($urandom_range(99) < 30) begin
        instrument = REF_READ_FIXED + $urandom_range(REF_READ_INSTRUMENTS - REF_READ_FIXED - 1);
        tick = PRICE_WIDTH'(instrument_config[instrument].tick_size);
        void'(send_reference(instrument, reference_price[instrument] +
                             tick * (PRICE_WIDTH'($urandom_range(4)) - 2)));
      end
    end
    begin
      wait_cycles(200);
      reads_start   = cycle;
      orders_before = orders_seen;
      for (int unsigned pass = 0; pass < 6; pass++)
      for (int unsigned index = 0; index < REF_READ_INSTRUMENTS; index++)
      ref_read_check(index, stamp[index]);
      windows = (cycle - reads_start) / longint'(PHASES);
      if (orders_seen + 1 < orders_before + windows)
        tb_error($sformatf(
                 "%0d orders in the %0d windows of the reads", orders_seen - orders_before, windows
                 ));
      reads_done = 1'b1;
    end
  join

  drain();
  final_checks();
  tb_note($sformatf("%0d reference rows read over %0d windows with orders", ref_reads_checked,
                    windows));
  if (ref_reads_checked != 6 * REF_READ_INSTRUMENTS) tb_error("not every reference row was read");
endtask
