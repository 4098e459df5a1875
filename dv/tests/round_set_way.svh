// Ways of a full set freed or taken by the earlier event of a round, and the last free way taken
// by one of two new orders in adjacent windows. Position keys of one set are (account, instrument)
// with the instruments below, whose fold is 0.
localparam int unsigned SET_WAY_INSTRUMENTS[5] = '{17, 34, 51, 68, 85};
localparam int unsigned SET_WAY_ORDER_ACCOUNT = 8;

// The next account whose position set is not the one the order cases fill with their own
// position, which stays open with fills on it.
function automatic int unsigned set_way_account(inout int unsigned next,
                                                input int unsigned instrument);
  while (erd_model_pkg::position_set_of(
      16'(next), 16'(SET_WAY_INSTRUMENTS[0])
  ) == erd_model_pkg::position_set_of(
      16'(SET_WAY_ORDER_ACCOUNT), 16'(instrument)
  ))
  next++;
  return next++;
endfunction

function automatic logic [7:0] set_way_request(logic [7:0] report_type);
  return report_type == REPORT_CANCEL_ACK ? ORDER_CANCEL : ORDER_NEW;
endfunction

function automatic logic [31:0] set_way_quantity(logic [7:0] report_type, logic [31:0] quantity);
  return report_type == REPORT_FULL_FILL ? quantity : 32'd0;
endfunction

// FULL OPEN-ORDER SET
// K1 to K4 fill one set, the report closes K1 and K5 of the same set arrives in the same round.
task automatic set_way_order_case(logic [7:0] report_type, int arrangement, int unsigned set,
                                  int unsigned instrument);
  logic [63:0] ids[5];
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int order_tag;
  int report_tag;
  string what;

  what = $sformatf("order set %0d freed by report %0d, %s", set, report_type,
                   round_arrangement_name(arrangement));
  foreach (ids[index]) ids[index] = round_id_in_set(ROUND_SESSION, set);
  for (int index = 0; index < 4; index++)
    void'(round_new(SET_WAY_ORDER_ACCOUNT, instrument, 1'b0, ids[index], 32'd1));
  if (report_type == REPORT_CANCEL_ACK)
    void'(send_cancel(ROUND_SESSION, SET_WAY_ORDER_ACCOUNT, instrument, 1'b0, ids[0]));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  report_tag = round_report(
      report_type,
      set_way_request(
          report_type
      ),
      SET_WAY_ORDER_ACCOUNT,
      instrument,
      ids[0],
      set_way_quantity(
          report_type, 32'd1
      ),
      report_cycle
  );
  order_tag = round_new(SET_WAY_ORDER_ACCOUNT, instrument, 1'b0, ids[4], 32'd1, order_cycle);
  round_expect(order_tag, round_report_applies_first(arrangement
               ) ? REASON_NONE : REASON_ORDER_SET_FULL, what);
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  round_settle();
  round_read_order(ROUND_SESSION, ids[0], what);
  round_read_order(ROUND_SESSION, ids[4], what);
  round_close_all();
endtask

// FULL POSITION SET
// P1 to P4 fill one set and the report zeroes P1, either by the cancel ack of its only order or
// by a fill that brings its net back to 0. A new order on P5 of the same set shares the round.
task automatic set_way_position_case(bit by_fill, int arrangement, int unsigned account);
  logic [63:0] ids[5];
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int order_tag;
  int report_tag;
  string what;

  what = $sformatf(
      "position set of account %0d freed by %s, %s",
      account,
      by_fill ? "a fill" : "a cancel ack",
      round_arrangement_name(
          arrangement
      )
  );
  foreach (ids[index]) ids[index] = round_fresh_id();
  if (by_fill) begin
    logic [63:0] short_id;
    short_id = round_fresh_id();
    void'(round_new(account, SET_WAY_INSTRUMENTS[0], 1'b1, short_id, 32'd10));
    round_quiet();
    void'(round_report(
        REPORT_FULL_FILL, ORDER_NEW, account, SET_WAY_INSTRUMENTS[0], short_id, 32'd10
    ));
  end
  for (int index = 0; index < 4; index++)
    void'(round_new(
        account, SET_WAY_INSTRUMENTS[index], 1'b0, ids[index], index == 0 ? 32'd10 : 32'd1
    ));
  if (!by_fill) void'(send_cancel(ROUND_SESSION, account, SET_WAY_INSTRUMENTS[0], 1'b0, ids[0]));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  if (by_fill)
    report_tag = round_report(
        REPORT_FULL_FILL, ORDER_NEW, account, SET_WAY_INSTRUMENTS[0], ids[0], 32'd10, report_cycle
    );
  else
    report_tag = round_report(
        REPORT_CANCEL_ACK,
        ORDER_CANCEL,
        account,
        SET_WAY_INSTRUMENTS[0],
        ids[0],
        32'd0,
        report_cycle
    );
  order_tag = round_new(account, SET_WAY_INSTRUMENTS[4], 1'b0, ids[4], 32'd1, order_cycle);
  round_expect(order_tag, round_report_applies_first(arrangement
               ) ? REASON_NONE : REASON_POSITION_SET_FULL, what);
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  round_settle();
  round_read_position(account, SET_WAY_INSTRUMENTS[0], what);
  round_read_position(account, SET_WAY_INSTRUMENTS[4], what);
  round_read_account(account, what);
  round_close_all();
endtask

// LAST FREE WAY
// Three ways of a set are taken. Two new orders of adjacent windows both want the fourth, and
// each window also carries an ack of an order already in the set. With `tight` the first order
// arrives at phase 3 and the second at phase 0 of the next window, one cycle later.
task automatic set_way_last_order(bit tight, int unsigned set, int unsigned instrument);
  logic [63:0] ids[5];
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int tag;
  string what;

  what =
      $sformatf("last way of order set %0d, %s", set, tight ? "one cycle apart" : "drawn phases");
  foreach (ids[index]) ids[index] = round_id_in_set(ROUND_SESSION, set);
  for (int index = 0; index < 3; index++)
    void'(round_new(SET_WAY_ORDER_ACCOUNT, instrument, 1'b0, ids[index], 32'd1));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  for (int unsigned window = 0; window < 2; window++) begin
    round_cycles($urandom_range(ROUND_TIE), round_slot(window_start, window, 0), report_cycle,
                 order_cycle);
    if (tight) order_cycle = round_slot(window_start, window, window == 0 ? 3 : 0);
    void'(round_report(
        REPORT_ACK, ORDER_NEW, SET_WAY_ORDER_ACCOUNT, instrument, ids[window], 32'd0, report_cycle
    ));
    tag = round_new(SET_WAY_ORDER_ACCOUNT, instrument, 1'b0, ids[3+window], 32'd1, order_cycle);
    round_expect(tag, window == 0 ? REASON_NONE : REASON_ORDER_SET_FULL, $sformatf(
                 "%s, order %0d", what, window));
  end

  round_settle();
  round_read_order(ROUND_SESSION, ids[3], what);
  round_close_all();
endtask

task automatic set_way_last_position(bit tight, int unsigned account);
  logic [63:0] ids[5];
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int tag;
  string what;

  what = $sformatf(
      "last way of the position set of account %0d, %s",
      account,
      tight ? "one cycle apart" : "drawn phases"
  );
  foreach (ids[index]) ids[index] = round_fresh_id();
  for (int index = 0; index < 3; index++)
    void'(round_new(account, SET_WAY_INSTRUMENTS[index], 1'b0, ids[index], 32'd1));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  for (int unsigned window = 0; window < 2; window++) begin
    round_cycles($urandom_range(ROUND_TIE), round_slot(window_start, window, 0), report_cycle,
                 order_cycle);
    if (tight) order_cycle = round_slot(window_start, window, window == 0 ? 3 : 0);
    void'(round_report(
        REPORT_ACK,
        ORDER_NEW,
        account,
        SET_WAY_INSTRUMENTS[window],
        ids[window],
        32'd0,
        report_cycle
    ));
    tag =
        round_new(account, SET_WAY_INSTRUMENTS[3+window], 1'b0, ids[3+window], 32'd1, order_cycle);
    round_expect(tag, window == 0 ? REASON_NONE : REASON_POSITION_SET_FULL, $sformatf(
                 "%s, order %0d", what, window));
  end

  round_settle();
  round_read_position(account, SET_WAY_INSTRUMENTS[3], what);
  round_close_all();
endtask

// FREED AND TAKEN AGAIN
// The report of the first window frees a way that its order takes, so the order of the next
// window finds the set full again.
task automatic set_way_freed_and_taken(bit positions, int unsigned set, int unsigned account,
                                       int unsigned instrument);
  logic [63:0] ids[6];
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int tag;
  int unsigned first_instrument;
  string what;

  what = $sformatf("%s set freed and taken again", positions ? "position" : "order");
  foreach (ids[index])
    ids[index] = positions ? round_fresh_id() : round_id_in_set(ROUND_SESSION, set);
  for (int index = 0; index < 4; index++)
    void'(round_new(
        account, positions ? SET_WAY_INSTRUMENTS[index] : instrument, 1'b0, ids[index], 32'd1
    ));
  first_instrument = positions ? SET_WAY_INSTRUMENTS[0] : instrument;
  void'(send_cancel(ROUND_SESSION, account, first_instrument, 1'b0, ids[0]));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles($urandom_range(1) != 0 ? ROUND_TIE : ROUND_REPORT_FIRST, window_start, report_cycle,
               order_cycle);
  void'(round_report(
      REPORT_CANCEL_ACK, ORDER_CANCEL, account, first_instrument, ids[0], 32'd0, report_cycle
  ));
  tag = round_new(account, positions ? SET_WAY_INSTRUMENTS[4] : instrument, 1'b0, ids[4], 32'd1,
                  order_cycle);
  round_expect(tag, REASON_NONE, {what, ", first order"});
  // the second new order needs a fifth key of its own in the position set
  tag = round_new(
      account,
      positions ? SET_WAY_INSTRUMENTS[0] : instrument,
      1'b0,
      ids[5],
      32'd1,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, positions ? REASON_POSITION_SET_FULL : REASON_ORDER_SET_FULL, {
               what, ", second order"});

  round_settle();
  round_close_all();
endtask

task automatic test_round_set_way();
  int unsigned instrument;
  int unsigned set;
  int unsigned account;
  logic [7:0] report_types[4];

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  foreach (SET_WAY_INSTRUMENTS[index]) round_instrument(SET_WAY_INSTRUMENTS[index]);
  for (int unsigned index = 8; index < 40; index++)
    round_account(index, ROUND_NO_POSITION_LIMIT, ROUND_NO_CREDIT_LIMIT);
  round_configure_end();
  foreach (SET_WAY_INSTRUMENTS[index])
    if (erd_model_pkg::position_set_of(
            16'd9, 16'(SET_WAY_INSTRUMENTS[index])
        ) != erd_model_pkg::position_set_of(
            16'd9, 16'(SET_WAY_INSTRUMENTS[0])
        ))
      tb_error("the position keys of the test do not share a set");

  // A REPORT FREES A WAY OF A FULL OPEN-ORDER SET
  report_types = '{REPORT_CANCEL_ACK, REPORT_FULL_FILL, REPORT_REJECT, REPORT_UNSOLICITED};
  set = 0;
  foreach (report_types[type_index])
    for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++) begin
      set_way_order_case(report_types[type_index], arrangement, set % OPEN_SETS, instrument);
      set++;
    end

  // A REPORT ZEROES A POSITION OF A FULL POSITION SET
  account = 9;
  for (int by_fill = 0; by_fill < 2; by_fill++)
    for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
      set_way_position_case(1'(by_fill), arrangement, set_way_account(account, instrument));

  // TWO NEW ORDERS WANT THE LAST FREE WAY
  for (int tight = 0; tight < 2; tight++) begin
    set_way_last_order(1'(tight), (set++) % OPEN_SETS, instrument);
    set_way_last_position(1'(tight), set_way_account(account, instrument));
  end
  set_way_freed_and_taken(1'b0, (set++) % OPEN_SETS, SET_WAY_ORDER_ACCOUNT, instrument);
  set_way_freed_and_taken(1'b1, 0, set_way_account(account, instrument), instrument);

  round_finish();
endtask
