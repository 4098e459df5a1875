task automatic test_framing();
  order_beat0_t beat0;
  order_beat1_t beat1;
  report_beat_t report;
  logic [7:0] bad_types[3] = '{8'd3, 8'd4, 8'hff};
  logic [7:0] bad_sides[3] = '{8'd2, 8'd3, 8'hff};

  start_gate();
  start_of_day(8, 8, 4);
  default_traffic();

  // A FEW GOOD ORDERS TO MATCH REPORTS AGAINST
  for (int unsigned index = 0; index < 4; index++)
    void'(send_new(
        index, index, index, 1'b0, 64'(500 + index), good_price(index), good_quantity(index, 4)
    ));
  wait_sources_idle();

  // ORDER FRAMING ERRORS AT EVERY PHASE
  for (int phase = 0; phase < PHASES; phase++) begin
    beat0 = make_order_beat0(ORDER_NEW, SIDE_BUY, 8'd1, 16'd1, 16'd1, 64'(600 + phase));
    beat1 = make_order_beat1(good_price(1), good_quantity(1, 1));
    void'(send_order(beat0, beat1, FRAME_TRUNCATED, 0, phase));
    beat0.client_order_id = 64'(610 + phase);
    void'(send_order(beat0, beat1, FRAME_NO_LAST, 0, phase));
    beat0.client_order_id = 64'(620 + phase);
    beat0.kind = 8'h4E;
    void'(send_order(beat0, beat1, FRAME_NORMAL, 0, phase));
    beat0.kind = KIND_ORDER;
    beat0.client_order_id = 64'(630 + phase);
    void'(send_order(beat0, beat1, FRAME_NORMAL, 0, phase));
  end

  // A truncated order followed by a first beat two cycles later, in the same window.
  beat0 = make_order_beat0(ORDER_NEW, SIDE_SELL, 8'd2, 16'd2, 16'd2, 64'd640);
  beat1 = make_order_beat1(good_price(2), good_quantity(2, 1));
  void'(send_order(beat0, beat1, FRAME_TRUNCATED, 0, 0));
  beat0.client_order_id = 64'd641;
  void'(send_order(beat0, beat1, FRAME_NORMAL, 1));

  // BAD FIELDS, ALONE AND UNDER A FRAMING ERROR
  foreach (bad_types[index]) begin
    beat0 = make_order_beat0(bad_types[index], SIDE_BUY, 8'd0, 16'd0, 16'd0, 64'(650 + index));
    void'(send_order(beat0, make_order_beat1(good_price(0), good_quantity(0, 1))));
    beat0 = make_order_beat0(ORDER_NEW, bad_sides[index], 8'd0, 16'd0, 16'd0, 64'(660 + index));
    void'(send_order(beat0, make_order_beat1(good_price(0), good_quantity(0, 1))));
    beat0 = make_order_beat0(ORDER_CANCEL, bad_sides[index], 8'd0, 16'd0, 16'd0, 64'd500);
    void'(send_order(beat0, make_order_beat1(good_price(0), good_quantity(0, 1))));
  end
  beat0 = make_order_beat0(8'd7, 8'd9, 8'd0, 16'd0, 16'd0, 64'd670);
  void'(send_order(beat0, make_order_beat1(good_price(0), good_quantity(0, 1)), FRAME_TRUNCATED));
  beat0 = make_order_beat0(8'd7, 8'd9, 8'd0, 16'd0, 16'd0, 64'd671);
  void'(send_order(beat0, make_order_beat1(good_price(0), good_quantity(0, 1)), FRAME_NO_LAST));

  // MALFORMED REPORTS, SOME NAMING LIVE ORDERS
  report = make_report(
      REPORT_PARTIAL_FILL,
      ORDER_NEW,
      8'd0,
      16'd0,
      16'd0,
      64'd500,
      good_price(
          0
      ),
      good_quantity(
          0, 1)
  );
  void'(send_report(report, 1'b0));
  report.kind = 8'h51;
  void'(send_report(report));
  report.kind = KIND_REPORT;
  for (int unsigned report_type = REPORT_TYPES; report_type < REPORT_TYPES + 3; report_type++) begin
    report.report_type = 8'(report_type);
    void'(send_report(report));
  end
  report.report_type = 8'hff;
  void'(send_report(report));
  report.report_type = REPORT_PARTIAL_FILL;
  foreach (bad_types[index]) begin
    report.request = bad_types[index];
    void'(send_report(report));
  end
  report.request = ORDER_NEW;
  report.kind = 8'h00;
  report.report_type = 8'd9;
  void'(send_report(report, 1'b0));

  // The order named above is still whole: fill it properly and cancel it.
  void'(send_fill(0, 0, 0, 64'd500, good_price(0), good_quantity(0, 1)));
  void'(send_cancel(1, 1, 1, 1'b0, 64'd501));
  wait_sources_idle();
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 1, 1, 1, 64'd501));

  // RANDOM TRAFFIC WITH FRAMING ERRORS
  traffic.frame_error_percent = 20;
  u_order_source.idle_percent = 40;
  u_egress_sink.ready_percent = 60;
  run_random_traffic(300, 70, 20);

  drain();
  final_checks();
  for (int code = REASON_FRAMING; code <= REASON_BAD_FIELD; code++)
    if (model.reason_count(code) == 0) tb_error($sformatf("no verdict with reason %02h", code));
  if (model.malformed_reports() < 10) tb_error("malformed reports not all seen");
endtask
