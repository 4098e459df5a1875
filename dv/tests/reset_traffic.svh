bit reset_traffic_stop;

task automatic reset_traffic_background();
  logic [31:0] data;
  while (!reset_traffic_stop) begin
    void'(random_order());
    void'(random_report());
    if ($urandom_range(3) == 0) void'(random_reference(traffic.instruments));
    if ($urandom_range(3) == 0) reg_read(REG_REASON_COUNT, data);
    while (!reset_traffic_stop && u_order_source.items.size() > 4) @(posedge clk);
  end
endtask

task automatic test_reset_traffic();
  longint unsigned rise;
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned accepted;
  int order_tag;
  int report_tag;
  int ref_tag;

  start_gate();
  start_of_day(8, 8, 4);
  default_traffic();

  for (int unsigned round = 0; round < 3; round++) begin
    // TRAFFIC, THEN RESET IN THE MIDDLE OF IT
    u_egress_sink.ready_percent = 60;
    u_audit_sink.ready_percent = round == 1 ? 50 : 100;
    reset_traffic_stop = 1'b0;
    fork
      reset_traffic_background();
    join_none
    wait_cycles(150 + $urandom_range(40));
    assert_reset(3 + round);
    reset_traffic_stop = 1'b1;
    u_egress_sink.always_ready();
    u_audit_sink.always_ready();

    // RELEASE, THEN AN ACCESS ON EVERY PORT IN THE FIRST CYCLE OUT OF RESET
    release_reset();
    rise = cycle + 1;
    @(posedge clk);
    order_tag =
        send_new(0, 0, 0, 1'b0, 64'd900, good_price(0), good_quantity(0, 1), ANY_PHASE, rise + 2);
    report_tag = send_fill(0, 0, 0, 64'd900, good_price(0), good_quantity(0, 1), 1'b0, ORDER_NEW,
                           ANY_PHASE, rise + 2);
    ref_tag = send_reference(1, reference_price[1], 1'b0, rise + 2);
    wait_until_cycle(rise + 2);
    fork
      begin
        u_axil.write(REG_TABLE_COMMAND, 32'(COMMAND_READ), resp, accepted);
        if (resp !== RESP_SLVERR) tb_error("table command accepted during init");
      end
      begin
        u_axil.read(REG_ID, data, resp);
        if (data !== GATE_ID || resp !== RESP_OKAY) tb_error("ID read wrong during init");
      end
    join
    if (u_order_source.was_taken(
            order_tag
        ) || u_report_source.was_taken(
            report_tag
        ) || u_ref_source.was_taken(
            ref_tag
        ))
      tb_error("stream beat taken before init ended");

    // INIT AND TRAFFIC AGAIN
    wait_streams_open();
    wait_sources_idle();
    if (u_order_source.taken_cycle[order_tag] != open_cycle ||
          u_report_source.taken_cycle[report_tag] != open_cycle ||
          u_ref_source.taken_cycle[ref_tag] != open_cycle)
      tb_error("held stream beats not taken in the cycle the streams opened");
    reg_read_check(REG_EPOCH, 32'd0, "EPOCH after reset");
    start_of_day(8, 8, 4);
    u_egress_sink.ready_percent = 70;
    run_random_traffic(100, 70, 20);
    drain();
    final_checks();
  end
endtask
