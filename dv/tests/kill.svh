logic [63:0] kill_next_id = 64'd5000;

// One kill write, and one order whose first beat is `offset` cycles after the write is accepted.
task automatic kill_write_case(logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                               int unsigned offset, int unsigned session, int unsigned account);
  longint unsigned start;
  longint unsigned accepted;
  longint unsigned taken;
  logic [1:0] resp;
  int tag;

  wait_sources_idle();
  wait_cycles(2 * PHASES);
  start = cycle + 3;
  tag = send_new(
      session,
      account,
      1,
      1'b0,
      kill_next_id++,
      good_price(
          1
      ),
      good_quantity(
          1, 1
      ),
      ANY_PHASE,
      start + kill_write_latency + offset
  );
  wait_until_cycle(start);
  u_axil.write(addr, data, resp, accepted);
  wait_taken(tag, taken);
  if (taken != accepted + offset)
    tb_error($sformatf(
             "kill case missed: order at %0d, write accepted at %0d, wanted offset %0d",
             taken,
             accepted,
             offset
             ));
endtask

// The pin is raised between edges, so the first edge that samples it high ends cycle tp.
task automatic kill_pin_case(int unsigned offset, int unsigned session, int unsigned account);
  longint unsigned tp;
  longint unsigned taken;
  int tag;

  wait_sources_idle();
  wait_cycles(2 * PHASES);
  tp = cycle + 3;
  tag = send_new(
      session,
      account,
      1,
      1'b0,
      kill_next_id++,
      good_price(
          1
      ),
      good_quantity(
          1, 1
      ),
      ANY_PHASE,
      tp + offset
  );
  wait_until_cycle(tp);
  #(HALF_PERIOD / 2);
  kill_pin = 1'b1;
  wait_cycles(6);
  @(negedge clk);
  kill_pin = 1'b0;
  wait_taken(tag, taken);
  if (taken != tp + offset)
    tb_error($sformatf("kill pin case missed: order at %0d, pin sampled at %0d", taken, tp));
  wait_cycles(4);
  reg_write(REG_KILL_GLOBAL, 32'd0);
endtask

task automatic kill_open_orders(int unsigned count, int unsigned account_base,
                                int unsigned accounts);
  for (int unsigned index = 0; index < count; index++)
    void'(send_new(
        index % 4,
        account_base + index % accounts,
        index % 8,
        index[0],
        kill_next_id++,
        good_price(
            index % 8
        ),
        good_quantity(
            index % 8, 1)
    ));
  wait_sources_idle();
endtask

task automatic test_kill();
  int unsigned kill_offsets[3] = '{0, 1, 4};
  logic [31:0] status;
  logic [63:0] first_id;
  int unsigned open_indices[$];
  int unsigned rejected;
  int unsigned cancels = 0;
  order_entry_t entry;
  start_gate();
  start_of_day(8, 8, 4);
  kill_measure_write_latency();
  kill_open_orders(24, 0, 8);

  // AXI4-LITE KILLS AT tw, tw + 1 AND tw + 4
  foreach (kill_offsets[index]) begin
    int unsigned offset;
    offset = kill_offsets[index];
    kill_write_case(REG_KILL_GLOBAL, 32'd1, offset, 0, 0);
    reg_write(REG_KILL_GLOBAL, 32'd0);
    kill_write_case(REG_KILL_SESSION, 32'd1 << 1, offset, 1, 2);
    kill_write_case(REG_KILL_SESSION, 32'd0, offset, 1, 2);
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'd3);
    kill_write_case(REG_KILL_ACCOUNT, 32'd1, offset, 2, 3);
    kill_write_case(REG_KILL_ACCOUNT, 32'd0, offset, 2, 3);
  end

  // KILL PIN AT tp + 1, tp + 2 AND tp + 4
  kill_pin_case(1, 0, 4);
  kill_pin_case(2, 0, 4);
  kill_pin_case(4, 0, 4);

  // CANCELS AND REPLACES OF A KILLED ACCOUNT
  // The drains wait for the walk to end, so that the next kill or reject starts one from idle.
  drain_walk(100);
  first_id = kill_next_id;
  kill_open_orders(8, 5, 1);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd5);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8);
  for (int unsigned index = 0; index < 8; index++)
    void'(send_cancel(index % 4, 5, index % 8, index[0], first_id + index));
  void'(send_replace(0, 5, 0, 1'b0, first_id, good_price(0), good_quantity(0, 2)));
  drain_walk(400);

  // An exchange reject of a gate cancel puts the order back on the walk. Some orders of the batch
  // find their open-order or position set full, so the reject and the acks go only to those that
  // the model holds open. The rearm comes 18 cycles after the reject's window, so STATUS is not
  // read before then.
  for (int unsigned index = 0; index < 8; index++)
    if (model.get_order(8'(index % 4), first_id + index, entry)) open_indices.push_back(index);
  if (open_indices.size() < 2)
    tb_error($sformatf(
             "%0d orders of account 5 open, too few to reject and ack", open_indices.size()));
  rejected = open_indices.pop_front();
  void'(send_answer(
      REPORT_REJECT, ORDER_CANCEL, rejected % 4, 5, rejected % 8, first_id + rejected
  ));
  wait_sources_idle();
  wait_cycles(6 * PHASES);
  drain_walk(400);
  foreach (u_scoreboard.egress_cancel_key[number])
    if (u_scoreboard.egress_cancel_key[number] == {8'(rejected % 4), first_id + rejected})
      cancels++;
  if (cancels != 2)
    tb_error($sformatf("%0d gate cancels of the order whose cancel was rejected, not 2", cancels));
  foreach (open_indices[position])
    void'(send_answer(
        REPORT_CANCEL_ACK,
        ORDER_CANCEL,
        open_indices[position] % 4,
        5,
        open_indices[position] % 8,
        first_id + open_indices[position]
    ));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain(200);

  // A SECOND KILL IN THE MIDDLE OF A WALK
  kill_open_orders(40, 6, 2);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd6);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("STATUS.walking not set after a kill");
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd7);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("walk ended before the second kill was written");
  wait_status_clear(STATUS_WALKING);
  for (int unsigned index = 0; index < 4; index++)
    void'(send_new(
        index, 6 + index % 2, 0, 1'b0, kill_next_id++, good_price(0), good_quantity(0, 1)
    ));

  // CLEAR AND TRADE AGAIN
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd6);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  wait_cycles(8);
  default_traffic();
  run_random_traffic(100, 60, 10);

  drain(600);
  final_checks();
  if (gate_cancels_seen == 0) tb_error("no gate cancels seen");
endtask
