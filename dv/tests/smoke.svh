task automatic test_smoke();
  start_gate();
  start_of_day(4, 4, 2);

  // ACCEPTED AND REJECTED ORDERS
  for (int unsigned index = 0; index < 4; index++)
    void'(send_new(
        index % 2,
        index,
        index,
        index[0],
        64'(100 + index),
        good_price(
            index
        ),
        good_quantity(
            index, 2)
    ));
  void'(send_new(5, 0, 0, 1'b0, 64'd200, good_price(0), good_quantity(0, 1)));
  void'(send_new(0, 0, 0, 1'b0, 64'd100, good_price(0), good_quantity(0, 1)));
  void'(send_new(0, 1, 1, 1'b0, 64'd201, good_price(1), 32'd0));

  // REPORTS
  void'(send_answer(REPORT_ACK, ORDER_NEW, 0, 0, 0, 64'd100));
  void'(send_fill(1, 1, 1, 64'd101, good_price(1), good_quantity(1, 1)));
  void'(send_fill(0, 2, 2, 64'd102, good_price(2), good_quantity(2, 2), 1'b1));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, 0, 0, 64'd999));

  drain();
  final_checks();
endtask
