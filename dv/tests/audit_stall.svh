task automatic test_audit_stall();
  longint unsigned verdicts_before;
  logic [31:0] drops;

  start_gate();
  start_of_day(16, 8, 6);
  default_traffic();

  // FULL RATE WITH THE AUDIT SINK STALLING IN BURSTS
  u_audit_sink.burst_stall_percent = 3;
  u_audit_sink.burst_stall_max = 60;
  u_audit_sink.ready_percent = 90;
  u_egress_sink.ready_percent = 100;
  verdicts_before = verdicts_seen;
  run_random_traffic(1500, 100, 30, 1'b1);
  wait_sources_idle();
  if (order_stall_cycles != 0) tb_error("audit stalls reached the order stream");

  // A LONG FULL STALL, THEN RELEASE
  u_audit_sink.stall = 1'b1;
  run_random_traffic(100, 100, 0, 1'b1);
  wait_sources_idle();
  u_audit_sink.stall = 1'b0;

  drain();
  final_checks();
  reg_read(REG_AUDIT_DROPS, drops);
  tb_note($sformatf(
          "audit: %0d records dropped, %0d gap flags without a verdict or report drop",
          drops,
          audit_unexplained_gaps
          ));
  if (drops == 0) tb_error("no audit record was dropped");
  if (verdicts_seen - verdicts_before != 1600) tb_error("verdicts lost under audit stalls");
endtask
