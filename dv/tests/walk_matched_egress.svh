localparam int unsigned MATCHED_ACCOUNT = 3;
localparam int unsigned MATCHED_SETS = 6;
localparam int unsigned MATCHED_WINDOWS = 160;  // windows of egress ready every other cycle
localparam int unsigned MATCHED_LEAD_WINDOWS = 8;  // of those, before the kill

bit matched_running;
logic [63:0] matched_next_id;

// A cancel of an unknown order in every window keeps two beats a window flowing into egress
// without touching the tables.
task automatic matched_orders();
  fork
    while (matched_running) begin
      while (u_order_source.items.size() > 4 && matched_running) @(posedge clk);
      if (matched_running)
        void'(send_cancel(1, WALK_TRADED_ACCOUNT, 1, 1'b0, matched_next_id++, 0));
    end
  join_none
endtask

// Egress ready every other cycle takes exactly the inflow of one order per window, so the only
// room for gate cancels in the skid buffer is what ingress backpressure leaves. The walk must
// still get every cancel out while the orders keep coming.
task automatic test_walk_matched_egress();
  logic [63:0] next_id = 64'd150000;
  logic [63:0] id;
  longint unsigned kill_cycle;
  longint unsigned last_cancel;
  longint unsigned sent_before;
  longint unsigned stalls_before;
  int unsigned sent;

  start_gate();
  start_of_day(8, 8, 4);
  for (int unsigned index = 0; index < MATCHED_SETS; index++) begin
    id = exposure_id_in_set(0, 2 * index + 1, next_id);
    next_id = id + 1;
    void'(send_new(0, MATCHED_ACCOUNT, 2, 1'b0, id, good_price(2), good_quantity(2, 1)));
  end
  wait_sources_idle();
  wait_cycles(60);

  // ORDERS IN EVERY WINDOW, EGRESS READY EVERY OTHER CYCLE
  matched_next_id = 64'hbeef_0000;
  matched_running = 1'b1;
  matched_orders();
  wait_cycles(10 * PHASES);
  stalls_before = order_stall_cycles;
  sent_before = gate_cancels_seen;
  kill_cycle = 0;
  last_cancel = 0;
  sent = 0;
  for (int unsigned index = 0; index < MATCHED_WINDOWS * PHASES; index++) begin
    @(negedge clk);
    u_egress_sink.stall = index % 2 == 0;
    if (index == MATCHED_LEAD_WINDOWS * PHASES) begin
      fork
        begin
          reg_write(REG_KILL_ACCOUNT_INDEX, 32'(MATCHED_ACCOUNT));
          reg_write(REG_KILL_ACCOUNT, 32'd1);
        end
      join_none
      kill_cycle = cycle;
    end
    if (gate_cancels_seen != sent_before + longint'(sent)) last_cancel = cycle;
    sent = int'(gate_cancels_seen - sent_before);
  end
  @(negedge clk);
  u_egress_sink.stall = 1'b0;
  tb_note($sformatf(
          "matched egress: %0d of %0d gate cancels left in %0d cycles after the kill at %0d, last at %0d, %0d order stall cycles",
          sent,
          MATCHED_SETS,
          MATCHED_WINDOWS * PHASES - MATCHED_LEAD_WINDOWS * PHASES,
          kill_cycle,
          last_cancel,
          order_stall_cycles - stalls_before
          ));
  if (sent != MATCHED_SETS)
    tb_error($sformatf(
             "%0d of %0d gate cancels left egress in %0d windows of orders at full rate with egress ready every other cycle",
             sent,
             MATCHED_SETS,
             MATCHED_WINDOWS - MATCHED_LEAD_WINDOWS
             ));

  // EGRESS READY, THE WALK ENDS
  matched_running = 1'b0;
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen - sent_before != longint'(MATCHED_SETS))
    tb_error($sformatf(
             "%0d gate cancels once egress was ready, expected %0d",
             gate_cancels_seen - sent_before,
             MATCHED_SETS
             ));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain();
  final_checks();
endtask
