task automatic test_skid_backpressure();
  localparam int unsigned ORDERS_IN_SKID = SKID_DEPTH / 2;
  localparam int unsigned STALL_CYCLES = 400;
  longint unsigned beats_before;
  longint unsigned taken;
  longint unsigned first_taken;
  longint unsigned last_taken;
  int tags[$];

  start_gate();
  start_of_day(8, 8, 4);
  default_traffic();
  traffic.frame_error_percent = 0;

  // STALL
  u_egress_sink.stall = 1'b1;
  wait_cycles(8);
  beats_before = u_order_source.beats_taken;
  for (int unsigned count = 0; count < ORDERS_IN_SKID + 4; count++) tags.push_back(random_order());
  for (int unsigned count = 0; count < ORDERS_IN_SKID + 4; count++) void'(random_report());
  wait_cycles(STALL_CYCLES);

  taken = u_order_source.beats_taken - beats_before;
  tb_note($sformatf("skid: %0d order beats taken with egress stalled", taken));
  if (taken != SKID_DEPTH)
    tb_error($sformatf("%0d order beats taken with egress stalled, expected %0d", taken, SKID_DEPTH
             ));
  if (!u_order_source.was_taken(tags[0]) || !u_order_source.was_taken(tags[ORDERS_IN_SKID-1]))
    tb_error("first orders not taken while the skid buffer had room");
  else begin
    first_taken = u_order_source.taken_cycle[tags[0]];
    last_taken  = u_order_source.taken_cycle[tags[ORDERS_IN_SKID-1]];
    if (last_taken - first_taken > PHASES * (ORDERS_IN_SKID - 1) + PHASES - 1)
      tb_error($sformatf(
               "%0d orders took %0d cycles to enter the skid buffer",
               ORDERS_IN_SKID,
               last_taken - first_taken
               ));
  end
  if (u_egress_sink.beats != 0) tb_error("egress moved while stalled");

  // RELEASE
  u_egress_sink.stall = 1'b0;
  u_egress_sink.ready_percent = 50;
  run_random_traffic(200, 80, 10);

  // STALL AGAIN UNDER LOAD
  u_egress_sink.stall = 1'b1;
  for (int unsigned count = 0; count < 3 * ORDERS_IN_SKID; count++) begin
    void'(random_order());
    void'(random_report());
  end
  wait_cycles(STALL_CYCLES);
  u_egress_sink.stall = 1'b0;

  drain();
  final_checks();
endtask
