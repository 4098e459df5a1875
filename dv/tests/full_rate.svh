task automatic test_full_rate();
  localparam int unsigned WINDOWS = 4000;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint unsigned orders_before;
  longint unsigned reports_before;
  longint unsigned orders_taken;
  longint unsigned reports_taken;
  longint unsigned windows;

  start_gate();
  start_of_day(16, 8, 6);
  default_traffic();
  traffic.frame_error_percent = 0;

  // Sources stay two records ahead and present a record only at its window's phase 0.
  wait_phase(0);
  clear_measurements();
  orders_before = orders_seen;
  reports_before = reports_seen;
  first_cycle = cycle + 1;
  for (int unsigned count = 0; count < WINDOWS; count++) begin
    while (u_order_source.items.size() > 4 || u_report_source.items.size() > 2) @(posedge clk);
    void'(random_order(0));
    void'(random_report(0));
  end
  wait_sources_idle();
  last_cycle = cycle;
  wait_cycles(2);

  orders_taken = orders_seen - orders_before;
  reports_taken = reports_seen - reports_before;
  windows = (last_cycle - first_cycle + 1) / PHASES;
  tb_note(
      $sformatf(
      "full rate: %0d orders and %0d reports in %0d windows", orders_taken, reports_taken, windows
      ));
  tb_note($sformatf(
          "full rate: %0d order stall cycles, %0d report stall cycles",
          order_stall_cycles,
          report_stall_cycles
          ));
  if (order_stall_cycles != 0 || report_stall_cycles != 0)
    tb_error("ingress backpressure at one order and one report per window");
  if (orders_taken != WINDOWS || reports_taken != WINDOWS || windows > WINDOWS + 1)
    tb_error("traffic did not run at one order and one report per window");

  drain();
  final_checks();
endtask
