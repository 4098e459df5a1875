// Orders on one position in consecutive windows, each at a drawn phase of its window.
localparam int unsigned BACK_TO_BACK_COLLAR = 42;  // instrument with a collar of 5 increments

function automatic longint unsigned back_to_back_slot(longint unsigned window_start,
                                                      int unsigned windows);
  return round_slot(window_start, windows, $urandom_range(3));
endfunction

task automatic back_to_back_run(string what, int unsigned account, int unsigned instrument,
                                bit sell, logic [63:0] ids[4], logic [31:0] quantities[4],
                                logic [7:0] reasons[4], int unsigned middle_instrument = 0,
                                logic signed [PRICE_WIDTH-1:0] middle_price = ROUND_PRICE);
  longint unsigned window_start;
  int tag;
  @(posedge clk);
  window_start = round_window_at(8);
  for (int unsigned index = 0; index < 4; index++) begin
    int unsigned order_instrument;
    logic signed [PRICE_WIDTH-1:0] price;
    order_instrument = index == 1 && middle_instrument != 0 ? middle_instrument : instrument;
    price = index == 1 ? middle_price : ROUND_PRICE;
    tag = round_new(
        account,
        order_instrument,
        sell,
        ids[index],
        quantities[index],
        back_to_back_slot(
            window_start, index
        ),
        price
    );
    round_expect(tag, round_reason(reasons[index], sell), $sformatf("%s, order %0d", what, index));
  end
  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_close_all();
endtask

task automatic test_back_to_back();
  instrument_row_t row;
  int unsigned instrument;
  logic [63:0] ids[4];
  logic [63:0] first_id;
  logic [7:0] reasons[4];
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int arrangement;
  int tag;

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  row = make_instrument(24'd1, 32'd1, 32'd1);
  row.collar_buy = 32'sd5;
  row.collar_sell = 32'sd5;
  load_instrument(BACK_TO_BACK_COLLAR, row);
  load_reference(BACK_TO_BACK_COLLAR, ROUND_PRICE, tod_ns);
  round_account(8, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_account(9, ROUND_NO_POSITION_LIMIT, 96'd1000);
  round_account(10, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_account(11, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_account(12, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_account(13, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_configure_end();

  // POSITION LIMIT
  // 6 fits, 6 more would reach 12, the 4 after it fits exactly because the 6 was refused.
  sell = 1'($urandom);
  foreach (ids[index]) ids[index] = round_fresh_id();
  reasons = '{REASON_NONE, ROUND_POSITION_REASON, REASON_NONE, ROUND_POSITION_REASON};
  back_to_back_run("position limit", 8, instrument, sell, ids, '{6, 6, 4, 1}, reasons);

  // CREDIT LIMIT
  sell = 1'($urandom);
  foreach (ids[index]) ids[index] = round_fresh_id();
  reasons = '{REASON_NONE, REASON_CREDIT_LIMIT, REASON_NONE, REASON_CREDIT_LIMIT};
  back_to_back_run("credit limit", 9, instrument, sell, ids, '{6, 6, 4, 1}, reasons);

  // MIDDLE ORDER OUT OF ITS COLLAR
  sell = 1'($urandom);
  foreach (ids[index]) ids[index] = round_fresh_id();
  reasons = '{REASON_NONE, REASON_COLLAR, REASON_NONE, ROUND_POSITION_REASON};
  back_to_back_run("collar", 10, instrument, sell, ids, '{6, 6, 4, 1}, reasons, BACK_TO_BACK_COLLAR,
                   sell ? 40'sd94 : 40'sd106);

  // MIDDLE ORDER A DUPLICATE OF THE FIRST
  sell = 1'($urandom);
  foreach (ids[index]) ids[index] = round_fresh_id();
  ids[1]  = ids[0];
  reasons = '{REASON_NONE, REASON_DUPLICATE, REASON_NONE, ROUND_POSITION_REASON};
  back_to_back_run("duplicate", 11, instrument, sell, ids, '{6, 4, 4, 1}, reasons);

  // MIDDLE ORDER A REPLACE REFUSED FOR THE LIMIT
  // K holds 4, a new 4 makes 8, K up to 7 would make 11, K up to 6 makes 10, and 1 more is 11.
  sell = 1'($urandom);
  first_id = round_fresh_id();
  void'(round_new(13, instrument, sell, first_id, 32'd4));
  round_quiet();
  @(posedge clk);
  window_start = round_window_at(8);
  tag =
      round_new(13, instrument, sell, round_fresh_id(), 32'd4, back_to_back_slot(window_start, 0));
  round_expect(tag, REASON_NONE, "replace, order 0");
  tag = round_replace(13, instrument, sell, first_id, 32'd7, back_to_back_slot(window_start, 1));
  round_expect(tag, round_reason(ROUND_POSITION_REASON, sell), "replace, order 1");
  tag = round_replace(13, instrument, sell, first_id, 32'd6, back_to_back_slot(window_start, 2));
  round_expect(tag, REASON_NONE, "replace, order 2");
  tag =
      round_new(13, instrument, sell, round_fresh_id(), 32'd1, back_to_back_slot(window_start, 3));
  round_expect(tag, round_reason(ROUND_POSITION_REASON, sell), "replace, order 3");
  round_settle();
  round_read_position(13, instrument, "replace");
  round_close_all();

  // A REPORT IN EVERY WINDOW
  // K0 holds 4 with a cancel pending. Fills of K0 move open quantity into net and leave the
  // worst case alone; the cancel ack of the third window frees the 2 left, and whether the third
  // order sees that depends on the arrangement drawn for that window.
  sell = 1'($urandom);
  first_id = round_fresh_id();
  void'(round_new(12, instrument, sell, first_id, 32'd4));
  void'(send_cancel(ROUND_SESSION, 12, instrument, sell, first_id));
  round_quiet();
  @(posedge clk);
  window_start = round_window_at(8);
  arrangement  = $urandom_range(ROUND_TIE);
  for (int unsigned index = 0; index < 4; index++) begin
    round_cycles(index == 2 ? arrangement : $urandom_range(ROUND_TIE), round_slot(
                 window_start, index, 0), report_cycle, order_cycle);
    if (index < 2)
      void'(round_report(
          REPORT_PARTIAL_FILL, ORDER_CANCEL, 12, instrument, first_id, 32'd1, report_cycle
      ));
    else if (index == 2)
      void'(round_report(
          REPORT_CANCEL_ACK, ORDER_CANCEL, 12, instrument, first_id, 32'd0, report_cycle
      ));
    ids[index] = round_fresh_id();
    tag = round_new(
        12,
        instrument,
        sell,
        ids[index],
        index == 1 ? 32'd3 : index == 2 ? 32'd4 : 32'd4 - 3 * index / 3,
        order_cycle
    );
    // worst case before each order: 4, 8, 8 or 6, then 10 or 6
    if (index == 0) reasons[index] = REASON_NONE;
    else if (index == 1) reasons[index] = ROUND_POSITION_REASON;
    else if (index == 2)
      reasons[index] = round_report_applies_first(
          arrangement
      ) ? REASON_NONE : ROUND_POSITION_REASON;
    else reasons[index] = reasons[2] == REASON_NONE ? ROUND_POSITION_REASON : REASON_NONE;
    round_expect(tag, round_reason(reasons[index], sell), $sformatf(
                 "reports, order %0d, %s", index, round_arrangement_name(arrangement)));
  end
  round_settle();
  round_read_position(12, instrument, "reports");
  round_read_account(12, "reports");

  round_finish();
endtask
