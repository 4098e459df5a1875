logic [63:0] short_sell_next_id = 64'd12000;

// Orders of one account in windows that follow each other, checked for adjacency.
task automatic short_sell_paced(int unsigned account, int unsigned instrument,
                                logic [31:0] sells[$]);
  int tags[$];
  longint unsigned taken;
  longint unsigned previous;
  foreach (sells[index])
    tags.push_back(send_new(
                   0, account, instrument, 1'b1, short_sell_next_id++, 40'sd1000, sells[index], 0));
  foreach (tags[index]) begin
    wait_taken(tags[index], taken);
    if (index > 0 && taken != previous + PHASES)
      tb_error($sformatf("sells %0d and %0d not in adjacent windows", index - 1, index));
    previous = taken;
  end
  wait_sources_idle();
endtask

task automatic test_short_sell();
  instrument_row_t row;
  logic [63:0] long_id;
  logic [63:0] sale_id;

  start_gate();
  start_of_day(8, 8, 4);
  set_enable(1'b0);

  // instruments 3 and 4 restrict short sales for account class 5, which is account 5's
  row = make_instrument(24'd1, 32'd1, 32'd1);
  row.short_sell_restricted = 8'b0010_0000;
  load_instrument(3, row);
  load_reference(3, 40'sd1000, tod_ns);
  load_instrument(4, row);
  load_reference(4, 40'sd1000, tod_ns);
  set_enable(1'b1);
  wait_cycles(8);

  // LONG POSITION OF 10
  long_id = short_sell_next_id++;
  void'(send_new(0, 5, 3, 1'b0, long_id, 40'sd1000, 32'd10));
  wait_sources_idle();
  void'(send_fill(0, 5, 3, long_id, 40'sd1000, 32'd10, 1'b1));
  wait_sources_idle();
  wait_cycles(4 * PHASES);

  // LONG SALE, THEN SALES TO FLAT AND ONE PAST IT
  // Open sell 4 then 10 against net 10 is a long sale, and the next sell of 1 makes it short.
  sale_id = short_sell_next_id;
  short_sell_paced(5, 3, '{32'd4});
  short_sell_paced(5, 3, '{32'd6, 32'd1});

  // SHORT SALE ON A FLAT POSITION
  short_sell_paced(5, 4, '{32'd1});

  // REPLACE WHOSE DELTA MAKES IT SHORT
  void'(send_replace(0, 5, 3, 1'b1, sale_id, 40'sd1000, 32'd5));
  wait_sources_idle();

  // UNRESTRICTED CLASS AND THE BUY SIDE
  void'(send_new(0, 6, 3, 1'b1, short_sell_next_id++, 40'sd1000, 32'd1));
  void'(send_new(0, 5, 4, 1'b0, short_sell_next_id++, 40'sd1000, 32'd1));

  drain();
  final_checks();
  if (model.reason_count(REASON_SHORT_SELL_RESTRICTED) != 3)
    tb_error($sformatf(
             "%0d short-sell rejects, expected 3", model.reason_count(REASON_SHORT_SELL_RESTRICTED)
             ));
  if (model.reason_count(REASON_NONE) != 5)
    tb_error($sformatf("%0d accepts, expected 5", model.reason_count(REASON_NONE)));
endtask
