logic [63:0] skew_next_id = 64'd95000;
localparam int unsigned SKEW_KILLED_ACCOUNT = 5;
localparam int unsigned SKEW_KILLED_SESSION = 2;

// Cycles from the call to the acceptance of an idle write with the given delays of aw and w
task automatic skew_latency(int unsigned aw_delay, int unsigned w_delay,
                            output int unsigned latency);
  logic [1:0] resp;
  longint unsigned accepted;
  longint unsigned first;
  @(posedge clk);
  first = cycle + 1;
  u_axil.aw_delay_fixed = int'(aw_delay);
  u_axil.w_delay_fixed = int'(w_delay);
  u_axil.write(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * (TABLE_DATA_WORDS - 1)), 32'd0, resp, accepted);
  u_axil.aw_delay_fixed = -1;
  u_axil.w_delay_fixed = -1;
  if (resp !== RESP_OKAY) tb_error("TABLE_DATA write refused");
  latency = int'(accepted - first);
endtask

// One write with aw and w apart, and one order of the scope whose first beat comes `offset`
// cycles after the later of the two handshakes. The model decides the verdict from the write's
// acceptance.
task automatic skew_case(logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                         int unsigned aw_delay, int unsigned w_delay, int offset,
                         int unsigned session, int unsigned account);
  int unsigned latency;
  longint unsigned start;
  longint unsigned accepted;
  longint unsigned taken;
  logic [1:0] resp;
  int tag;

  wait_sources_idle();
  skew_latency(aw_delay, w_delay, latency);
  wait_cycles(2 * PHASES);
  start = cycle + 3;
  tag = send_new(
      session,
      account,
      3,
      1'b1,
      skew_next_id++,
      good_price(
          3
      ),
      good_quantity(
          3, 1
      ),
      ANY_PHASE,
      start + longint'(latency) + longint'(offset)
  );
  wait_until_cycle(start);
  u_axil.aw_delay_fixed = int'(aw_delay);
  u_axil.w_delay_fixed = int'(w_delay);
  u_axil.write(addr, data, resp, accepted);
  u_axil.aw_delay_fixed = -1;
  u_axil.w_delay_fixed = -1;
  if (resp !== RESP_OKAY) tb_error($sformatf("write %03h with skewed aw and w refused", addr));
  wait_taken(tag, taken);
  if (longint'(taken) != longint'(accepted) + longint'(offset))
    tb_error($sformatf(
             "skew case missed: order at %0d, write %03h accepted at %0d (aw %0d, w %0d), wanted offset %0d",
             taken,
             addr,
             accepted,
             aw_delay,
             w_delay,
             offset
             ));
endtask

int unsigned skew_epoch;
bit skew_command_done;

// The response follows the boundary, so EPOCH and the open bank have moved before it.
task automatic skew_commit_case(int unsigned aw_delay, int unsigned w_delay, int unsigned phase,
                                logic [31:0] max_quantity);
  account_row_t account;
  logic [1:0] resp;
  longint unsigned accepted;
  logic [31:0] epoch;
  logic [31:0] status;

  account = account_config[1];
  account.max_quantity = max_quantity;
  table_stage_ok(TABLE_ACCOUNT, 1, image_t'(account));
  account_config[1] = account;
  for (int unsigned count = 0; count < 6; count++)
    void'(send_new(0, 1, 0, 1'b0, skew_next_id++, good_price(0), good_quantity(0, 2), 0));
  wait_cycles(2 * PHASES);
  wait_phase(phase);
  u_axil.aw_delay_fixed = int'(aw_delay);
  u_axil.w_delay_fixed = int'(w_delay);
  u_axil.write(REG_COMMIT, 32'd1, resp, accepted);
  u_axil.aw_delay_fixed = -1;
  u_axil.w_delay_fixed = -1;
  if (resp !== RESP_OKAY) tb_error("COMMIT with skewed aw and w refused");
  tb_debug($sformatf("COMMIT accepted at %0d, phase %0d", accepted, phase_of(accepted)));
  skew_epoch++;
  fork
    reg_read(REG_EPOCH, epoch);
    reg_read(REG_STATUS, status);
  join
  if (epoch !== 32'(skew_epoch))
    tb_error($sformatf("EPOCH %0d read after the COMMIT response, expected %0d", epoch, skew_epoch));
  if (status[STATUS_OPEN_BANK] !== skew_epoch[0])
    tb_error($sformatf("STATUS.open bank %0b read after commit %0d", status[STATUS_OPEN_BANK],
                       skew_epoch));
  wait_sources_idle();
  wait_status_clear(STATUS_DRAINING);
endtask

task automatic skew_pin(bit level);
  @(negedge clk);
  kill_pin = level;
endtask

task automatic test_control_skew();
  int unsigned skews[2][2] = '{'{0, 9}, '{6, 1}};
  int offsets[2] = '{0, 1};
  logic [31:0] session_masks[3] = '{32'h5, 32'ha, 32'h0};
  logic [31:0] data;

  start_gate();
  start_of_day(8, 8, 4);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(SKEW_KILLED_ACCOUNT));
  u_axil.response_ready_percent = 60;

  // KILL AND ENABLE EDGES WITH AW AND W APART
  foreach (skews[case_index]) begin
    foreach (offsets[offset_index]) begin
      int unsigned aw_delay;
      int unsigned w_delay;
      int offset;
      aw_delay = skews[case_index][0];
      w_delay = skews[case_index][1];
      offset = offsets[offset_index];
      skew_case(REG_KILL_GLOBAL, 32'd1, aw_delay, w_delay, offset, 0, 0);
      skew_case(REG_KILL_GLOBAL, 32'd0, aw_delay, w_delay, offset, 0, 0);
      skew_case(REG_KILL_SESSION, 32'd1 << SKEW_KILLED_SESSION, aw_delay, w_delay, offset,
                SKEW_KILLED_SESSION, 1);
      skew_case(REG_KILL_SESSION, 32'd0, aw_delay, w_delay, offset, SKEW_KILLED_SESSION, 1);
      skew_case(REG_KILL_ACCOUNT, 32'd1, aw_delay, w_delay, offset, 1, SKEW_KILLED_ACCOUNT);
      skew_case(REG_KILL_ACCOUNT, 32'd0, aw_delay, w_delay, offset, 1, SKEW_KILLED_ACCOUNT);
      skew_case(REG_CONTROL, 32'd0, aw_delay, w_delay, offset, 3, 2);
      skew_case(REG_CONTROL, 32'd1, aw_delay, w_delay, offset, 3, 2);
    end
  end

  // COMMIT BOUNDARY WITH AW AND W APART
  skew_epoch = 1;
  for (int unsigned phase = 0; phase < PHASES; phase++) begin
    skew_commit_case(0, 6, phase, 32'd1);
    skew_commit_case(6, 0, phase, 32'd100);
  end

  // TABLE_STATUS WHILE A COMMAND WAITS
  // A report in every window holds a READ back for several windows. TABLE_STATUS.busy must read 1
  // while it waits and 0 once it has been answered.
  u_axil.response_ready_percent = 100;
  wait_sources_idle();
  for (int unsigned index = 0; index < 10; index++)
    void'(send_answer(REPORT_ACK, ORDER_NEW, 1, 1, 1, 64'd3_000_000 + 64'(index), 0, 0, 1));
  wait_cycles(PHASES);
  table_address(TABLE_ACCOUNT_STATE, 1);
  skew_command_done = 1'b0;
  fork
    begin
      logic [1:0] resp;
      table_command(COMMAND_READ, resp);
      if (resp !== RESP_OKAY) tb_error("READ behind reports refused");
      skew_command_done = 1'b1;
    end
    begin
      wait_cycles(3 * PHASES);
      reg_read(REG_TABLE_STATUS, data);
      if (skew_command_done)
        tb_error("TABLE_STATUS read held until the waiting READ was answered");
      else if (!data[TABLE_STATUS_BUSY])
        tb_error($sformatf("TABLE_STATUS %08h while a READ waits for a slot", data));
    end
  join
  reg_read(REG_TABLE_STATUS, data);
  if (data !== 32'd0) tb_error($sformatf("TABLE_STATUS %08h after the READ was answered", data));
  wait_sources_idle();

  // KILL PIN HELD ACROSS A CLEAR
  // A clear written while the pin is high leaves the bit set, and so does the pin falling.
  wait_sources_idle();
  wait_cycles(2 * PHASES);
  skew_pin(1'b1);
  wait_cycles(8);
  reg_write(REG_KILL_GLOBAL, 32'd0);
  wait_cycles(4);
  reg_read_check(REG_KILL_GLOBAL, 32'd1, "KILL_GLOBAL cleared while the pin is high");
  for (int unsigned index = 0; index < 3; index++)
    void'(send_new(index, 0, index, 1'b0, skew_next_id++, good_price(index), good_quantity(index, 1)
          ));
  wait_sources_idle();
  skew_pin(1'b0);
  wait_cycles(8);
  reg_read_check(REG_KILL_GLOBAL, 32'd1, "KILL_GLOBAL after the pin fell");
  for (int unsigned index = 0; index < 3; index++)
    void'(send_new(index, 0, index, 1'b0, skew_next_id++, good_price(index), good_quantity(index, 1)
          ));
  wait_sources_idle();

  // A register kill already set when the pin rises, and a register set and clear while it is high
  reg_write(REG_KILL_GLOBAL, 32'd1);
  wait_cycles(8);
  skew_pin(1'b1);
  wait_cycles(8);
  reg_write(REG_KILL_GLOBAL, 32'd1);
  reg_write(REG_KILL_GLOBAL, 32'd0);
  wait_cycles(8);
  skew_pin(1'b0);
  wait_cycles(8);
  reg_write(REG_KILL_GLOBAL, 32'd0);
  wait_cycles(4);
  reg_read_check(REG_KILL_GLOBAL, 32'd0, "KILL_GLOBAL cleared after the pin fell");
  for (int unsigned index = 0; index < 3; index++)
    void'(send_new(index, 0, index, 1'b0, skew_next_id++, good_price(index), good_quantity(index, 1)
          ));
  wait_status_clear(STATUS_WALKING);
  reg_read(REG_STATUS, data);
  tb_debug($sformatf("STATUS %08h at the end", data));

  // ONE KILL_SESSION WRITE SETTING SOME SESSIONS AND CLEARING OTHERS
  foreach (session_masks[step]) begin
    reg_write(REG_KILL_SESSION, session_masks[step]);
    for (int unsigned session = 0; session < 4; session++)
      void'(send_new(session, 6, session, 1'b0, skew_next_id++, good_price(session),
                     good_quantity(session, 1)));
    wait_sources_idle();
  end
  wait_status_clear(STATUS_WALKING);

  drain();
  final_checks();
endtask
