task automatic test_latency_random();
  start_gate();
  start_of_day(16, 8, 6);
  default_traffic();
  traffic.frame_error_percent  = 3;
  u_egress_sink.ready_percent  = 70;
  u_order_source.idle_percent  = 30;
  u_report_source.idle_percent = 30;

  run_random_traffic(1500, 70, 20);

  drain();
  final_checks();
endtask
