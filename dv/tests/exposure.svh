logic [63:0] exposure_next_id = 64'd9000;

function automatic logic [63:0] exposure_id_in_set(int unsigned session, int unsigned set,
                                                   logic [63:0] from);
  logic [63:0] id;
  id = from;
  while (open_set_hash(SESSION_INDEX_WIDTH'(session), id) != OPEN_SET_WIDTH'(set)) id++;
  return id;
endfunction

task automatic exposure_paced(int unsigned account, int unsigned instrument, bit sell,
                              logic [31:0] quantity[$]);
  foreach (quantity[index])
    void'(send_new(
        0, account, instrument, sell, exposure_next_id++, good_price(instrument), quantity[index], 0
    ));
  wait_sources_idle();
endtask

task automatic test_exposure();
  account_row_t account;
  instrument_row_t row;
  logic [63:0] id;
  logic [63:0] ids[$];
  int unsigned pairs_account[$];
  int unsigned pairs_instrument[$];
  int unsigned set;

  start_gate();
  start_of_day(16, 8, 4);
  set_enable(1'b0);

  // account 1: position limits of 10, account 2: a credit limit, account 3: no notional limit
  account = make_account(3'd1);
  account.long_limit = 48'd10;
  account.short_limit = 48'd10;
  load_account(1, account);
  row = make_instrument(24'd1, 32'd1, 32'd1);
  load_instrument(8, row);
  load_reference(8, 40'sd1000, tod_ns);
  account = make_account(3'd2);
  account.credit_limit = 96'd50_000;
  load_account(2, account);
  row = make_instrument(24'hff_ffff, 32'd1, 32'd1);
  load_instrument(9, row);
  load_reference(9, 40'sd1000, tod_ns);

  // five position keys that fold into one set, on instruments loaded here
  set = position_set_hash(16'd4, 16'd10);
  for (
      int unsigned instrument = 10;
      instrument < INSTRUMENTS && pairs_account.size() < 5;
      instrument++
  ) begin
    for (int unsigned account_index = 4; account_index < 8; account_index++) begin
      if (position_set_hash(
              16'(account_index), 16'(instrument)
          ) == POSITION_SET_WIDTH'(set) && pairs_account.size() < 5) begin
        pairs_account.push_back(account_index);
        pairs_instrument.push_back(instrument);
        load_instrument(instrument, make_instrument(24'd1, 32'd1, 32'd1));
        load_reference(instrument, 40'sd500, tod_ns);
      end
    end
  end
  if (pairs_account.size() < 5) tb_error("could not build a full position set");
  set_enable(1'b1);
  wait_cycles(8);

  // BACK TO BACK ON ONE POSITION, THE MIDDLE ONE REJECTED
  exposure_paced(1, 8, 1'b0, '{32'd6, 32'd6, 32'd4, 32'd1});
  exposure_paced(1, 8, 1'b1, '{32'd8, 32'd13, 32'd12, 32'd1});
  // a fill moves net, so the limits now bind on net plus open quantity
  void'(send_fill(0, 1, 8, exposure_next_id - 8, good_price(8), 32'd6, 1'b1));
  exposure_paced(1, 8, 1'b0, '{32'd1, 32'd0, 32'd1});

  // CREDIT EXACTLY AT AND ONE PAST THE LIMIT
  // Instrument 8 has a multiplier of 1, so each lot at 1000 is 1000 of notional.
  void'(send_new(0, 2, 8, 1'b0, exposure_next_id++, 40'sd1000, 32'd30));
  void'(send_new(0, 2, 8, 1'b0, exposure_next_id++, 40'sd1000, 32'd20));
  void'(send_new(0, 2, 8, 1'b0, exposure_next_id++, 40'sd1000, 32'd1));
  void'(send_new(0, 2, 8, 1'b1, exposure_next_id++, -40'sd1000, 32'd1));
  wait_sources_idle();
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, 2, 8, exposure_next_id - 4));
  void'(send_new(0, 2, 8, 1'b0, exposure_next_id++, 40'sd1000, 32'd31));
  void'(send_new(0, 2, 8, 1'b0, exposure_next_id++, 40'sd1000, 32'd30));

  // DUPLICATE
  id = exposure_next_id++;
  void'(send_new(1, 0, 0, 1'b0, id, good_price(0), good_quantity(0, 1)));
  void'(send_new(1, 0, 0, 1'b0, id, good_price(0), good_quantity(0, 1)));
  void'(send_new(1, 0, 1, 1'b1, id, good_price(1), good_quantity(1, 1)));
  void'(send_new(2, 0, 0, 1'b0, id, good_price(0), good_quantity(0, 1)));

  // FULL OPEN-ORDER SET
  id = exposure_id_in_set(3, 5, 64'd1);
  for (int unsigned count = 0; count < 6; count++) begin
    ids.push_back(id);
    void'(send_new(3, 0, 2, 1'b0, id, good_price(2), good_quantity(2, 1)));
    id = exposure_id_in_set(3, 5, id + 1);
  end
  wait_sources_idle();
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 3, 0, 2, ids[1]));
  void'(send_new(3, 0, 2, 1'b0, ids[5], good_price(2), good_quantity(2, 1)));
  void'(send_new(3, 0, 2, 1'b0, ids[4], good_price(2), good_quantity(2, 1)));

  // FULL POSITION SET
  foreach (pairs_account[index])
    void'(send_new(
        0, pairs_account[index], pairs_instrument[index], 1'b0, exposure_next_id++, 40'sd500, 32'd1
    ));
  wait_sources_idle();
  void'(send_answer(
      REPORT_CANCEL_ACK,
      ORDER_CANCEL,
      0,
      pairs_account[0],
      pairs_instrument[0],
      exposure_next_id - 5
  ));
  wait_sources_idle();
  void'(send_new(
      0, pairs_account[4], pairs_instrument[4], 1'b1, exposure_next_id++, 40'sd500, 32'd1
  ));

  // REPLACE UP AND DOWN
  id = exposure_next_id++;
  void'(send_new(1, 0, 8, 1'b0, id, good_price(8), 32'd2));
  void'(send_replace(1, 0, 8, 1'b0, id, good_price(8), 32'd20));
  void'(send_replace(1, 0, 8, 1'b0, id, good_price(8), 32'd3));
  wait_sources_idle();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 1, 0, 8, id, good_price(8), 32'd20));
  id = exposure_next_id++;
  void'(send_new(1, 1, 8, 1'b0, id, good_price(8), 32'd2));
  void'(send_replace(1, 1, 8, 1'b0, id, good_price(8), 32'd20));
  void'(send_replace(1, 1, 8, 1'b0, id, good_price(8), 32'd3));
  wait_sources_idle();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 1, 1, 8, id, good_price(8), 32'd3));
  void'(send_replace(1, 1, 8, 1'b0, id, good_price(8), 32'd1));
  wait_sources_idle();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 1, 1, 8, id, good_price(8), 32'd1));
  void'(send_new(1, 1, 8, 1'b0, exposure_next_id++, good_price(8), 32'd1));
  id = exposure_next_id++;
  void'(send_new(1, 2, 8, 1'b0, id, 40'sd100, 32'd10));
  void'(send_replace(1, 2, 8, 1'b0, id, 40'sd200, 32'd10));
  void'(send_replace(1, 2, 8, 1'b0, id, 40'sd50, 32'd10));

  // 96-BIT CREDIT OVERFLOW
  // Each overfill adds about 2^95 of executed notional and closes its order.
  for (int unsigned count = 0; count < 3; count++) begin
    id = exposure_next_id++;
    void'(send_new(2, 3, 9, 1'b0, id, 40'sd1000, 32'd1));
    wait_sources_idle();
    void'(send_fill(2, 3, 9, id, 40'sh7f_ffff_ffff, 32'hffff_ffff));
    wait_sources_idle();
  end
  void'(send_new(2, 3, 9, 1'b0, exposure_next_id++, 40'sd1000, 32'd1));
  void'(send_new(2, 3, 9, 1'b1, exposure_next_id++, 40'sd1000, 32'd1));

  drain();
  final_checks();
  for (int code = REASON_DUPLICATE; code <= REASON_CREDIT_LIMIT; code++)
    if (code != REASON_UNKNOWN_ORDER && code != REASON_CANCEL_PENDING &&
          code != REASON_SHORT_SELL_RESTRICTED && model.reason_count(
            code
        ) == 0)
      tb_error($sformatf("no verdict with reason %02h", code));
endtask
