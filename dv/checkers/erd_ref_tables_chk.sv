// Checks of the configuration tables: staging bank fill and the slots of init, drain and writes.
module erd_ref_tables_chk
  import erd_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned LOOKUPS = 2,
    parameter int unsigned READ_LATENCY = 2,
    localparam int unsigned COUNT_WIDTH = $clog2(STAGING_ROWS) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [PHASE_WIDTH-1:0] phase,
    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    // verilator lint_off UNUSEDSIGNAL  // only the control fields are checked
    input table_request_t regs_tables_request,
    input table_reply_t tables_regs_reply_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic [BANKS-1:0][COUNT_WIDTH-1:0] bank_fill_count,
    input logic [BANKS-1:0][LOOKUPS-1:0][STAGING_ROWS-1:0] bank_match_q,
    input logic [BANKS-1:0][STAGING_ROWS-1:0] bank_valid,
    input logic open_bank,
    input logic commit_q,
    input logic [COUNT_WIDTH-1:0] active_fill_count,
    input logic [COUNT_WIDTH-1:0] drain_read_slot_q,
    input logic [READ_LATENCY-1:0] drain_read_q,
    input logic drain_buffer_valid_q,
    input logic drain_write,
    input logic command_issue,
    input logic command_write,
    input logic stage_issue,
    input logic read_done,
    input logic [CONFIG_ROW_WIDTH-1:0] read_row,

    input logic instrument_enable,
    input logic instrument_write,
    input logic [INSTRUMENT_INDEX_WIDTH-1:0] instrument_address,
    input logic [INSTRUMENT_ROW_WIDTH-1:0] instrument_write_data,
    input logic account_enable,
    input logic account_write,
    input logic [ACCOUNT_INDEX_WIDTH-1:0] account_address,
    input logic [ACCOUNT_ROW_WIDTH-1:0] account_write_data,
    input logic instrument_staging_enable,
    input logic account_staging_enable
);

  logic instrument_table_write;
  logic account_table_write;

  assign instrument_table_write = instrument_enable && instrument_write;
  assign account_table_write = account_enable && account_write;

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock
  // STAGING BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    fill_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_fill_count[bank] <= COUNT_WIDTH'(STAGING_ROWS));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_match
    for (genvar port = 0; port < LOOKUPS; port++) begin : g_port
      one_match_a :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_match_q[bank][port]));
    end
  end

  // DRAINING AND COMMIT
  // The drainer's own view, with the slot that a commit in the cycle before has cleared.
  logic [COUNT_WIDTH-1:0] drain_slot;
  logic draining;
  logic drainer_busy;

  assign drain_slot = commit_q ? '0 : drain_read_slot_q;
  assign draining = commit_q ? tables_regs_reply_q.draining_after_commit :
      tables_regs_reply_q.draining;
  assign drainer_busy = drain_slot < active_fill_count || |drain_read_q ||
      (drain_buffer_valid_q && !drain_write);

  commit_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tables_request.commit |-> !draining);
  draining_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) draining == drainer_busy);
  // The bank that has just become open is cleared a cycle late, so it must hold no tag by then.
  open_bank_empty_after_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |-> bank_valid[open_bank] == '0);

  // REPLY
  done_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tables_regs_reply_q.done == ((command_issue && command_write) || $past(
      stage_issue
  ) || read_done));
  row_after_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done |=> tables_regs_reply_q.row == $past(
      read_row
  ));

  // COMMAND KEY
  // Reads and stages compare their key in the cycle before valid, so row and table must not
  // change there.
  key_before_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tables_request.valid |-> $stable(
      regs_tables_request.row
  ) && $stable(
      regs_tables_request.table_id
  ));

  // INIT
  // While init runs every table write is the empty row of the init row, and staging is idle.
  instrument_init_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_init_active_q && instrument_enable |-> instrument_write &&
      32'(instrument_address) == 32'(regs_all_init_row_q) && instrument_write_data == '0);
  account_init_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_init_active_q && account_enable |-> account_write &&
      32'(account_address) == 32'(regs_all_init_row_q) && account_write_data == '0);
  staging_idle_in_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_init_active_q |-> !instrument_staging_enable && !account_staging_enable);

  // WRITE SLOTS
  // Register writes go in at phase 2 and drained rows at phase 3.
  instrument_write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_all_init_active_q && instrument_table_write |->
      phase inside {PHASE_ORDER_WRITE, PHASE_REPORT_WRITE});
  account_write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_all_init_active_q && account_table_write |->
      phase inside {PHASE_ORDER_WRITE, PHASE_REPORT_WRITE});
  // verilator lint_on SYNCASYNCNET

endmodule
