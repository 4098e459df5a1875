task automatic test_framing_one_beat();
  order_beat0_t beat0;
  order_beat1_t beat1;

  start_gate();
  start_of_day(8, 8, 4);

  // A one-beat record alone, at every phase
  for (int phase = 0; phase < PHASES; phase++) begin
    beat0 = make_order_beat0(ORDER_NEW, SIDE_BUY, 8'd1, 16'd1, 16'd1, 64'(700 + phase));
    beat1 = make_order_beat1(good_price(1), good_quantity(1, 1));
    void'(send_order(beat0, beat1, FRAME_ONE_BEAT, 0, phase));
    beat0.client_order_id = 64'(710 + phase);
    void'(send_order(beat0, beat1, FRAME_NORMAL, 0, phase));
  end

  // A one-beat record followed at once by a beat, which is taken as a record of its own
  for (int phase = 0; phase < PHASES; phase++) begin
    beat0 = make_order_beat0(ORDER_NEW, SIDE_SELL, 8'd2, 16'd2, 16'd2, 64'(720 + phase));
    beat1 = make_order_beat1(good_price(2), good_quantity(2, 1));
    void'(u_order_source.push(beat0, 1'b1, 0, phase));
    void'(u_order_source.push(beat1, 1'b1, 0, ANY_PHASE, 0, 1'b1));
    beat0.client_order_id = 64'(730 + phase);
    void'(send_order(beat0, beat1, FRAME_NORMAL, 0, phase));
  end

  drain();
  final_checks();
endtask
