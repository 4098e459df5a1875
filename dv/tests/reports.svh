logic [63:0] reports_next_id = 64'd7000;

// Places a fresh order and brings it to the state that a report for `request` answers.
task automatic reports_prepare(logic [7:0] request, int unsigned session, int unsigned account,
                               int unsigned instrument, bit sell, output logic [63:0] id);
  id = reports_next_id++;
  void'(send_new(
      session, account, instrument, sell, id, good_price(instrument), good_quantity(instrument, 4)
  ));
  if (request == ORDER_CANCEL) void'(send_cancel(session, account, instrument, sell, id));
  if (request == ORDER_REPLACE)
    void'(send_replace(
        session,
        account,
        instrument,
        sell,
        id,
        good_price(
            instrument, 1
        ),
        good_quantity(
            instrument, 6)
    ));
  wait_sources_idle();
endtask

// A report and an order of one entry, `offset` cycles apart (negative: report first).
task automatic reports_adjacent(logic [7:0] report_type, int offset, bit replace_order,
                                int unsigned instrument);
  logic [63:0] id;
  longint unsigned start;
  longint unsigned order_cycle;
  longint unsigned report_cycle;
  longint unsigned taken;
  int order_tag;
  int report_tag;

  reports_prepare(ORDER_NEW, 1, 2, instrument, 1'b0, id);
  wait_cycles(2 * PHASES);
  @(posedge clk);
  start = cycle + 4;
  order_cycle = offset < 0 ? start + longint'(-offset) : start;
  report_cycle = offset < 0 ? start : start + longint'(offset);
  if (replace_order)
    order_tag = send_replace(
        1,
        2,
        instrument,
        1'b0,
        id,
        good_price(
            instrument, -1
        ),
        good_quantity(
            instrument, 2
        ),
        ANY_PHASE,
        order_cycle
    );
  else order_tag = send_cancel(1, 2, instrument, 1'b0, id, ANY_PHASE, order_cycle);
  report_tag = send_answer(
      report_type,
      ORDER_NEW,
      1,
      2,
      instrument,
      id,
      good_price(
          instrument
      ),
      good_quantity(
          instrument, report_type == REPORT_FULL_FILL ? 4 : 1
      ),
      ANY_PHASE,
      report_cycle
  );
  wait_taken(order_tag, taken);
  wait_sources_idle();
  if (taken != order_cycle || !u_report_source.was_taken(
          report_tag
      ) || u_report_source.taken_cycle[report_tag] != report_cycle)
    tb_error($sformatf(
             "adjacent case missed: order at %0d for %0d, report for %0d",
             taken,
             order_cycle,
             report_cycle
             ));
  wait_sources_idle();
endtask

task automatic test_reports();
  logic [63:0] id;
  longint unsigned taken;
  int tag;

  start_gate();
  start_of_day(8, 8, 4);

  // EVERY REPORT TYPE AGAINST EVERY REQUEST
  for (int report_type = 0; report_type < REPORT_TYPES; report_type++) begin
    for (int request = 0; request <= ORDER_REPLACE; request++) begin
      int unsigned instrument;
      instrument = (report_type + request) % 8;
      reports_prepare(8'(request), 0, 1, instrument, 1'(report_type % 2), id);
      void'(send_answer(
          8'(report_type),
          8'(request),
          0,
          1,
          instrument,
          id,
          good_price(
              instrument, 1
          ),
          good_quantity(
              instrument, request == 2 ? 5 : 2)
      ));
      wait_sources_idle();
      void'(send_answer(REPORT_UNSOLICITED, ORDER_NEW, 0, 1, instrument, id));
    end
  end

  // FILL OR CANCEL ACK BESIDE A REPLACE OR CANCEL OF THE SAME ORDER, IN BOTH ORDERS
  for (int offset = -2; offset <= 2; offset++) begin
    reports_adjacent(REPORT_PARTIAL_FILL, offset, 1'b1, 3);
    reports_adjacent(REPORT_FULL_FILL, offset, 1'b1, 4);
    reports_adjacent(REPORT_PARTIAL_FILL, offset, 1'b0, 5);
    reports_adjacent(REPORT_CANCEL_ACK, offset, 1'b1, 6);
  end

  // EXCHANGE REJECT OF A REPLACE AND OF A CANCEL
  reports_prepare(ORDER_REPLACE, 2, 3, 1, 1'b1, id);
  void'(send_answer(REPORT_REJECT, ORDER_REPLACE, 2, 3, 1, id, good_price(1), good_quantity(1, 4)));
  void'(send_replace(2, 3, 1, 1'b1, id, good_price(1, 2), good_quantity(1, 3)));
  reports_prepare(ORDER_CANCEL, 2, 3, 2, 1'b0, id);
  void'(send_answer(REPORT_REJECT, ORDER_CANCEL, 2, 3, 2, id));
  void'(send_cancel(2, 3, 2, 1'b0, id));
  wait_sources_idle();
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 2, 3, 2, id));

  // A CANCEL ACK AND A NEW ORDER WITH THE SAME KEY IN ONE CYCLE
  reports_prepare(ORDER_CANCEL, 3, 4, 0, 1'b0, id);
  wait_cycles(PHASES);
  @(posedge clk);
  tag = send_new(3, 4, 0, 1'b1, id, good_price(0), good_quantity(0, 1), ANY_PHASE, cycle + 4);
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 3, 4, 0, id, 0, 0, ANY_PHASE, cycle + 4));
  wait_taken(tag, taken);
  if (u_report_source.last_taken_cycle != taken) tb_error("same-cycle case missed");

  // REPORTS FOR UNKNOWN ORDERS
  reports_prepare(ORDER_NEW, 3, 5, 2, 1'b0, id);
  void'(send_fill(3, 5, 2, id + 64'd100, good_price(2), good_quantity(2, 1)));
  void'(send_fill(3, 6, 2, id, good_price(2), good_quantity(2, 1)));
  void'(send_fill(3, 5, 3, id, good_price(2), good_quantity(2, 1)));
  void'(send_fill(2, 5, 2, id, good_price(2), good_quantity(2, 1)));
  void'(send_answer(REPORT_ACK, ORDER_NEW, 3, 5, 2, id));

  // REPLACE DOWN, THEN A FILL OF THE ORIGINAL TERMS BEFORE THE ANSWER
  id = reports_next_id++;
  void'(send_new(0, 6, 5, 1'b0, id, good_price(5), good_quantity(5, 10)));
  void'(send_replace(0, 6, 5, 1'b0, id, good_price(5), good_quantity(5, 4)));
  wait_sources_idle();
  void'(send_fill(0, 6, 5, id, good_price(5), good_quantity(5, 10), 1'b1));
  wait_sources_idle();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 0, 6, 5, id, good_price(5), 32'd0));
  wait_sources_idle();
  void'(send_new(0, 6, 5, 1'b0, id, good_price(5), good_quantity(5, 1)));
  // and with a replace up, filled in part, then rejected
  id = reports_next_id++;
  void'(send_new(0, 6, 6, 1'b1, id, good_price(6), good_quantity(6, 4)));
  void'(send_replace(0, 6, 6, 1'b1, id, good_price(6, 1), good_quantity(6, 9)));
  wait_sources_idle();
  void'(send_fill(0, 6, 6, id, good_price(6, -1), good_quantity(6, 3)));
  void'(send_fill(0, 6, 6, id, good_price(6, -1), good_quantity(6, 3)));
  void'(send_answer(REPORT_REJECT, ORDER_REPLACE, 0, 6, 6, id, good_price(6), good_quantity(6, 0)));
  wait_sources_idle();

  // OVERFILL
  reports_prepare(ORDER_NEW, 1, 7, 7, 1'b1, id);
  void'(send_fill(1, 7, 7, id, good_price(7, 5), good_quantity(7, 9), 1'b1));

  // RANDOM REPORT LOAD
  default_traffic();
  traffic.ids = 12;
  traffic.fill_percent = 60;
  run_random_traffic(400, 100, 10);

  drain();
  final_checks();
  for (int report_type = 0; report_type < REPORT_TYPES; report_type++)
    if (model.report_count(report_type) == 0)
      tb_error($sformatf("no applied report of type %0d", report_type));
  if (model.unknown_reports() == 0 || model.overfills() == 0)
    tb_error("unknown report or overfill not covered");
endtask
