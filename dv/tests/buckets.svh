logic [63:0] buckets_next_id = 64'd11000;

// One order with the time of day held at `tod` when its first beat arrives.
task automatic bucket_order(logic [63:0] tod, int unsigned session, int unsigned account,
                            logic [7:0] order_type = ORDER_NEW, bit misaligned = 1'b0);
  logic signed [PRICE_WIDTH-1:0] price;
  order_beat0_t beat0;
  u_tod.set(tod);
  wait_cycles(2);
  price = good_price(0) + (misaligned ? 1 : 0);
  if (order_type == ORDER_NEW) buckets_next_id++;
  beat0 = make_order_beat0(order_type, SIDE_BUY, 8'(session), 16'(account), 16'd0, buckets_next_id);
  void'(send_order(beat0, make_order_beat1(price, good_quantity(0, 1))));
  wait_sources_idle();
  wait_cycles(2);
endtask

task automatic bucket_refresh_references(logic [63:0] tod);
  u_tod.set(tod);
  wait_cycles(2);
  void'(send_reference(0, reference_price[0]));
  wait_sources_idle();
  wait_cycles(PHASES);
endtask

// The same steps for a session bucket and for an account bucket, each 1/64 token per ns.
task automatic bucket_steps(int unsigned session, int unsigned account, logic [63:0] base);
  logic [63:0] start;
  start = base;

  // full bucket of two, then empty
  bucket_refresh_references(start);
  bucket_order(start, session, account);
  bucket_order(start, session, account);
  bucket_order(start, session, account);

  // exact refill boundary
  bucket_order(start + 63, session, account);
  bucket_order(start + 64, session, account);

  // an order rejected for its tick still refills, and a cancel refills without taking
  bucket_order(start + 96, session, account, ORDER_NEW, 1'b1);
  bucket_order(start + 127, session, account, ORDER_CANCEL);
  bucket_order(start + 128, session, account);

  // a step backwards refills nothing but moves the bucket time
  bucket_order(start + 100, session, account);
  bucket_order(start + 163, session, account);
  bucket_order(start + 164, session, account);
  bucket_order(start + 164, session, account, ORDER_REPLACE);

  // across the wrap of the time of day
  // Each jump stays below 2^63 ns, which would count as a step backwards.
  bucket_refresh_references(start + 64'h4000_0000_0000_0000);
  bucket_order(start + 64'h4000_0000_0000_0000, session, account);
  bucket_refresh_references(start + 64'h8000_0000_0000_0000);
  bucket_order(start + 64'h8000_0000_0000_0000, session, account);
  bucket_refresh_references(64'hffff_ffff_ffff_ffd8);
  bucket_order(64'hffff_ffff_ffff_ffd8, session, account);
  bucket_order(64'hffff_ffff_ffff_ffd8, session, account);
  bucket_order(64'hffff_ffff_ffff_ffec, session, account);
  bucket_order(64'd23, session, account);
  bucket_order(64'd24, session, account);
  bucket_refresh_references(64'd1000);
  bucket_order(64'd1000, session, account);
endtask

task automatic test_buckets();
  account_row_t account;
  image_t image;
  logic [1:0] resp;

  start_gate();
  start_of_day(4, 4, 4);
  set_enable(1'b0);
  account = make_account(3'd1);
  account.rate = 32'h0400_0000;
  account.burst = 16'd2;
  load_account(1, account);
  set_session(1, 1'b1, 32'h0400_0000, 16'd2);
  commit_and_drain();
  set_enable(1'b1);
  u_tod.frozen = 1'b1;

  // SESSION BUCKET, ACCOUNT BUCKET WIDE OPEN
  bucket_steps(1, 0, tod_ns + 64'd100_000);

  // ACCOUNT BUCKET, SESSION BUCKET WIDE OPEN
  bucket_refresh_references(64'd2_000_000);
  bucket_steps(0, 1, 64'd2_000_000);

  // The account bucket is in the account state row.
  set_enable(1'b0);
  wait_cycles(8);
  table_read(TABLE_ACCOUNT_STATE, 1, image, resp);
  if (resp !== RESP_OKAY) tb_error("account state read refused");
  set_enable(1'b1);

  u_tod.frozen = 1'b0;
  drain();
  final_checks();
  if (model.reason_count(REASON_SESSION_RATE) < 4 || model.reason_count(REASON_ACCOUNT_RATE) < 4)
    tb_error("rate rejects not covered");
endtask
