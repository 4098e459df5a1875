// Reads every position entry and account state row through the table window and compares
// them with the model.
task automatic random_full_read_state();
  image_t image;
  logic [1:0] resp;
  position_entry_t position;
  account_state_t state;
  longint net;
  longint unsigned open_buy;
  longint unsigned open_sell;
  logic [NOTIONAL_WIDTH-1:0] open_notional;
  logic [NOTIONAL_WIDTH-1:0] executed_notional;
  int unsigned valid_entries;

  valid_entries = 0;
  for (int unsigned set = 0; set < POSITION_SETS; set++) begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_read(TABLE_POSITION, set, image, resp, way);
      position = image[POSITION_ENTRY_WIDTH-1:0];
      if (resp !== RESP_OKAY || !position.valid) continue;
      valid_entries++;
      if (!model.get_position(position.account, position.instrument, net, open_buy, open_sell))
        tb_error($sformatf(
                 "position %0d/%0d in the gate but not in the model",
                 position.account,
                 position.instrument
                 ));
      else if (longint'($signed(
              position.net
          )) != net || 64'(position.open_buy) != open_buy || 64'(position.open_sell) != open_sell)
        tb_error($sformatf(
                 "position %0d/%0d: net %0d buy %0d sell %0d, model %0d %0d %0d",
                 position.account,
                 position.instrument,
                 longint'($signed(
                     position.net
                 )),
                 position.open_buy,
                 position.open_sell,
                 net,
                 open_buy,
                 open_sell
                 ));
    end
  end
  for (int unsigned account = 0; account < ACCOUNTS; account++) begin
    table_read(TABLE_ACCOUNT_STATE, account, image, resp);
    state = image[ACCOUNT_STATE_WIDTH-1:0];
    model.get_account(16'(account), open_notional, executed_notional);
    if (state.open_notional != open_notional || state.executed_notional != executed_notional)
      tb_error($sformatf(
               "account %0d: open %0d executed %0d, model %0d %0d",
               account,
               state.open_notional,
               state.executed_notional,
               open_notional,
               executed_notional
               ));
  end
  tb_note($sformatf("read back %0d position entries and %0d account rows", valid_entries, ACCOUNTS
          ));
endtask

// A kill is cleared only once its walk is over, because a clear in the middle of a walk leaves
// the marks of that walk open, and the model cannot follow every later event on those orders.
task automatic random_full_control(int unsigned rounds);
  account_row_t account;
  for (int unsigned round = 0; round < rounds; round++) begin
    wait_cycles($urandom_range(600, 200));
    case ($urandom_range(
        3
    ))
      0: begin
        account = account_config[$urandom_range(day_accounts-1)];
        account.long_limit = 48'($urandom_range(60, 10));
        account.short_limit = 48'($urandom_range(60, 10));
        account.credit_limit = 96'($urandom_range(2_000_000, 200_000));
        table_stage_ok(TABLE_ACCOUNT, $urandom_range(day_accounts - 1), image_t'(account));
        commit_and_drain();
      end
      1: begin
        reg_write(REG_KILL_ACCOUNT_INDEX, 32'($urandom_range(day_accounts - 1)));
        reg_write(REG_KILL_ACCOUNT, 32'd1);
        wait_cycles($urandom_range(300, 50));
        wait_status_clear(STATUS_WALKING);
        reg_write(REG_KILL_ACCOUNT, 32'd0);
      end
      2: begin
        reg_write(REG_KILL_SESSION, 32'd1 << $urandom_range(day_sessions - 1));
        wait_cycles($urandom_range(300, 50));
        wait_status_clear(STATUS_WALKING);
        reg_write(REG_KILL_SESSION, 32'd0);
      end
      default: begin
        set_session($urandom_range(day_sessions - 1), 1'b1, 32'($urandom_range(
                    32'h4000_0000, 32'h0100_0000)), 16'($urandom_range(8, 2)));
        commit_and_drain();
      end
    endcase
  end
endtask

task automatic test_random_full();
  start_gate();
  start_of_day(6, 5, 4);
  default_traffic();
  traffic.ids = 24;
  traffic.frame_error_percent = 2;
  traffic.max_lots = 8;
  u_egress_sink.ready_percent = 80;
  u_audit_sink.burst_stall_percent = 1;
  u_audit_sink.burst_stall_max = 40;

  // Plusargs narrow a failing run down: no control events, or an audit sink that never stalls.
  if ($test$plusargs("AUDIT_READY")) u_audit_sink.always_ready();
  fork
    run_random_traffic(4000, 85, 20, 1'b1);
    if (!$test$plusargs("NO_CONTROL")) random_full_control(12);
  join

  drain(800);
  set_enable(1'b0);
  wait_cycles(8);
  random_full_read_state();
  final_checks();
endtask
