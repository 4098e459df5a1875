// Collar bound in basis points, as the gate must compute it
function automatic logic [63:0] bps_bound(logic signed [PRICE_WIDTH-1:0] reference,
                                          logic [15:0] bps);
  logic [127:0] product;
  product = 128'(abs_price(reference)) * 128'(bps) * 128'(BPS_SCALE);
  return 64'(product >> BPS_SHIFT);
endfunction

task automatic test_static_checks();
  instrument_row_t row;
  account_row_t account;
  logic [63:0] max_age;
  logic [63:0] bound;
  logic signed [PRICE_WIDTH-1:0] reference;
  logic [63:0] id;

  start_gate();
  start_of_day(12, 8, 4);
  set_enable(1'b0);
  id = 64'd1000;

  // CONFIGURATION
  // instrument 0: tick 7, lot 25, collar of 98 increments each side
  row = make_instrument(24'd10, 32'd7, 32'd25);
  row.collar_buy = 32'sd98;
  row.collar_sell = 32'sd98;
  load_instrument(0, row);
  load_reference(0, 40'sd7000, tod_ns);
  // instrument 1: collar in basis points, 50 bps buy and 120 bps sell
  row = make_instrument(24'd3, 32'd1, 32'd1);
  row.collar_bps = 1'b1;
  row.collar_buy = 32'sd50;
  row.collar_sell = 32'sd120;
  load_instrument(1, row);
  load_reference(1, 40'sd1_234_567, tod_ns);
  // instrument 2: restricted for class 3, short-sell restricted for class 4
  row = make_instrument(24'd1, 32'd1, 32'd1);
  row.restricted = 8'b0000_1000;
  row.short_sell_restricted = 8'b0001_0000;
  load_instrument(2, row);
  // instrument 3: valid, but no reference price row
  load_instrument(3, make_instrument(24'd1, 32'd1, 32'd1));
  table_write_ok(TABLE_REF_PRICE, 3, '0);
  // instrument 5: stale reference
  max_age = 64'd1_000_000;
  load_reference(5, 40'sd500, tod_ns - max_age - 64'd5000);
  // instrument 6: tick and lot sizes of 0
  row = make_instrument(24'd1, 32'd0, 32'd0);
  load_instrument(6, row);
  // instrument 7: a tick reciprocal one below the ceiling and a huge multiplier
  row = make_instrument(24'hff_ffff, 32'd3, 32'd1);
  row.tick_recip = row.tick_recip - 1;
  load_instrument(7, row);
  load_reference(7, 40'sd3000, tod_ns);
  // instrument 200: row left invalid
  table_write_ok(TABLE_INSTRUMENT, 200, '0);
  // account 1: quantity and notional limits
  account = make_account(3'd1);
  account.max_quantity = 32'd1000;
  account.max_notional = 64'd1_000_000;
  load_account(1, account);
  load_account(3, make_account(3'd3));
  load_account(4, make_account(3'd4));
  // account 63: row left invalid
  table_write_ok(TABLE_ACCOUNT, 63, '0);
  set_max_age(max_age);
  commit_and_drain();
  set_enable(1'b1);

  // FIELD, SESSION, ACCOUNT AND INSTRUMENT KEYS
  void'(send_order(
      make_order_beat0(
          8'd3, SIDE_BUY, 8'd0, 16'd0, 16'd0, id++
      ),
      make_order_beat1(
          40'sd7000, 32'd25)
  ));
  void'(send_new(9, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(31, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(32, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(255, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(0, 63, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(0, ACCOUNTS, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(0, 16'hffff, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(0, 0, 200, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(0, 0, INSTRUMENTS, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(0, 0, 16'hffff, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_cancel(0, 0, 16'hffff, 1'b0, id++));
  void'(send_replace(0, 63, 0, 1'b0, id++, 40'sd7000, 32'd25));

  // QUANTITY AND NOTIONAL LIMITS
  void'(send_new(0, 0, 0, 1'b0, id++, 40'sd7000, 32'd0));
  void'(send_replace(0, 0, 0, 1'b0, id++, 40'sd7000, 32'd0));
  void'(send_new(0, 1, 1, 1'b0, id++, 40'sd1_234_567, 32'd1000));
  void'(send_new(0, 1, 1, 1'b0, id++, 40'sd1_234_567, 32'd1001));
  // 27 x 12345 x 3 is 999,945 and 28 x 12345 x 3 is 1,036,980
  load_reference_by_feed(1, 40'sd12345);
  void'(send_new(0, 1, 1, 1'b0, id++, 40'sd12345, 32'd27));
  void'(send_new(0, 1, 1, 1'b0, id++, 40'sd12345, 32'd28));
  void'(send_new(0, 1, 1, 1'b1, id++, -40'sd12345, 32'd28));

  // TICK AND LOT, EXACT MULTIPLES AND OFF BY ONE
  for (int multiple = 999; multiple <= 1001; multiple++) begin
    void'(send_new(1, 0, 0, 1'b0, id++, PRICE_WIDTH'(7 * multiple), 32'd25));
    void'(send_new(1, 0, 0, 1'b0, id++, PRICE_WIDTH'(7 * multiple + 1), 32'd25));
    void'(send_new(1, 0, 0, 1'b0, id++, PRICE_WIDTH'(7 * multiple - 1), 32'd25));
    void'(send_new(1, 0, 0, 1'b1, id++, -PRICE_WIDTH'(7 * multiple), 32'd25));
  end
  for (int multiple = 1; multiple <= 3; multiple++) begin
    void'(send_new(1, 0, 0, 1'b0, id++, 40'sd7000, 32'(25 * multiple)));
    void'(send_new(1, 0, 0, 1'b0, id++, 40'sd7000, 32'(25 * multiple + 1)));
    void'(send_new(1, 0, 0, 1'b0, id++, 40'sd7000, 32'(25 * multiple - 1)));
  end
  void'(send_new(1, 0, 0, 1'b0, id++, 40'sd7000, 32'hffff_fffa));
  void'(send_new(1, 0, 6, 1'b0, id++, 40'sd0, 32'd1));
  void'(send_new(1, 0, 6, 1'b0, id++, 40'sd5, 32'd1));
  for (int multiple = 999; multiple <= 1001; multiple++)
    void'(send_new(1, 0, 7, 1'b0, id++, PRICE_WIDTH'(3 * multiple), 32'd1));

  // RESTRICTED AND SHORT-SELL RESTRICTED
  void'(send_new(2, 3, 2, 1'b0, id++, 40'sd1200 * 3, 32'd1));
  void'(send_new(2, 4, 2, 1'b0, id++, 40'sd1200 * 3, 32'd1));
  void'(send_new(2, 4, 2, 1'b1, id++, 40'sd1200 * 3, 32'd1));
  void'(send_new(2, 2, 2, 1'b1, id++, 40'sd1200 * 3, 32'd1));

  // COLLAR IN INCREMENTS
  // The bounds are 7098 and 6902, both multiples of the tick.
  for (int step = -1; step <= 1; step++) begin
    void'(send_new(0, 0, 0, 1'b0, id++, PRICE_WIDTH'(7098 + 7 * step), 32'd25));
    void'(send_new(0, 0, 0, 1'b1, id++, PRICE_WIDTH'(6902 + 7 * step), 32'd25));
  end

  // COLLAR IN BASIS POINTS
  reference = 40'sd1_234_567;
  load_reference_by_feed(1, reference);
  bound = bps_bound(reference, 16'd50);
  for (int step = -1; step <= 1; step++)
    void'(send_new(
        0, 0, 1, 1'b0, id++, reference + PRICE_WIDTH'(bound) + PRICE_WIDTH'(step), 32'd1
    ));
  bound = bps_bound(reference, 16'd120);
  for (int step = -1; step <= 1; step++)
    void'(send_new(
        0, 0, 1, 1'b1, id++, reference - PRICE_WIDTH'(bound) + PRICE_WIDTH'(step), 32'd1
    ));
  reference = -40'sd2_000_003;
  load_reference_by_feed(1, reference);
  bound = bps_bound(reference, 16'd50);
  for (int step = -1; step <= 1; step++)
    void'(send_new(
        0, 0, 1, 1'b0, id++, reference + PRICE_WIDTH'(bound) + PRICE_WIDTH'(step), 32'd1
    ));

  // DISABLED AND KILLED
  wait_sources_idle();
  set_enable(1'b0);
  wait_cycles(4);
  void'(send_new(0, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_cancel(0, 0, 0, 1'b0, id++));
  wait_sources_idle();
  wait_cycles(4);
  set_enable(1'b1);
  reg_write(REG_KILL_GLOBAL, 32'd1);
  wait_cycles(4);
  void'(send_new(0, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  wait_sources_idle();
  reg_write(REG_KILL_GLOBAL, 32'd0);
  reg_write(REG_KILL_SESSION, 32'd1 << 2);
  wait_cycles(4);
  void'(send_new(2, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(1, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  wait_sources_idle();
  reg_write(REG_KILL_SESSION, 32'd0);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd4);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(4);
  void'(send_new(2, 4, 0, 1'b0, id++, 40'sd7000, 32'd25));
  void'(send_new(2, 0, 0, 1'b0, id++, 40'sd7000, 32'd25));
  wait_sources_idle();
  reg_write(REG_KILL_ACCOUNT, 32'd0);

  // REFERENCE MISSING, CLEARED AND STALE
  // The time of day moves past every other reference's age here, so this comes last.
  void'(send_new(3, 0, 3, 1'b0, id++, 40'sd100, good_quantity(3, 1)));
  void'(send_reference(4, 40'sd100, 1'b1));
  wait_cycles(8);
  void'(send_new(3, 0, 4, 1'b0, id++, 40'sd100, good_quantity(4, 1)));
  void'(send_new(3, 0, 5, 1'b0, id++, 40'sd500, good_quantity(5, 1)));
  wait_sources_idle();
  static_stale_boundary(5, max_age, id);

  drain();
  final_checks();
  for (int code = REASON_BAD_FIELD; code <= REASON_COLLAR; code++)
    if (model.reason_count(code) == 0) tb_error($sformatf("no verdict with reason %02h", code));
endtask

task automatic load_reference_by_feed(int unsigned instrument,
                                      logic signed [PRICE_WIDTH-1:0] price);
  wait_sources_idle();
  void'(send_reference(instrument, price));
  wait_sources_idle();
  wait_cycles(PHASES);
endtask

// Orders whose age is exactly the maximum and one more, with the time of day held still.
task automatic static_stale_boundary(int unsigned instrument, logic [63:0] max_age,
                                     ref logic [63:0] id);
  logic [63:0] stamp;
  void'(send_reference(instrument, 40'sd500));
  wait_sources_idle();
  wait_cycles(PHASES);
  u_tod.frozen = 1'b1;
  stamp = last_reference_tod;
  u_tod.set(stamp + max_age);
  wait_cycles(2);
  void'(send_new(3, 0, instrument, 1'b0, id++, 40'sd500, good_quantity(instrument, 1)));
  wait_sources_idle();
  u_tod.set(stamp + max_age + 1);
  wait_cycles(2);
  void'(send_new(3, 0, instrument, 1'b1, id++, 40'sd500, good_quantity(instrument, 1)));
  wait_sources_idle();
  u_tod.set(stamp - 64'd10);
  wait_cycles(2);
  void'(send_new(3, 0, instrument, 1'b1, id++, 40'sd500, good_quantity(instrument, 1)));
  wait_sources_idle();
  u_tod.set(stamp + max_age + 64'd1000);
  u_tod.frozen = 1'b0;
  wait_cycles(2);
endtask
