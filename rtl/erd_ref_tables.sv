// Instrument and account configuration tables with two staging banks and their drainer.
module erd_ref_tables
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lane_t ingress_all_order_w1,
    input lane_t ingress_all_report_w1,
    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    input  table_request_t regs_tables_request,
    input  logic           regs_tables_open_bank_q,
    output table_reply_t   tables_regs_reply_q,

    output instrument_row_t tables_all_order_instrument_w2,
    output account_row_t    tables_all_order_account_w2,
    output instrument_row_t tables_all_report_instrument_w2  // multiplier only
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned LOOKUPS = 2;
  localparam int unsigned PORT_LANE = 0;  // order instrument at phase 0, report instrument after
  localparam int unsigned PORT_SHARED = 1;  // order account at phase 0, command key after
  localparam int unsigned SLOT_WIDTH = $clog2(STAGING_ROWS);
  localparam int unsigned COUNT_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned STAGING_DEPTH = BANKS * STAGING_ROWS;
  localparam int unsigned STAGING_ADDRESS_WIDTH = $clog2(STAGING_DEPTH);
  localparam int unsigned KEY_ROW_WIDTH = INSTRUMENT_INDEX_WIDTH;
  localparam int unsigned KEY_WIDTH = KEY_ROW_WIDTH + 1;  // account-table flag over the row
  localparam int unsigned READ_LATENCY = 2;  // RAM request to read data

  localparam logic [COUNT_WIDTH-1:0] BANK_FULL = COUNT_WIDTH'(STAGING_ROWS);
  localparam logic [INSTRUMENT_FIELD_WIDTH-1:0] INSTRUMENT_LIMIT =
      INSTRUMENT_FIELD_WIDTH'(INSTRUMENTS);
  localparam logic [ACCOUNT_FIELD_WIDTH-1:0] ACCOUNT_LIMIT = ACCOUNT_FIELD_WIDTH'(ACCOUNTS);

  if (ACCOUNT_INDEX_WIDTH > KEY_ROW_WIDTH) begin : g_bad_key
    $error("staging key row field is narrower than an account index");
  end

  // SCHEDULE
  // Every RAM returns read data two cycles after the request, so each read is placed two cycles
  // before its data is used and each key compare one cycle before its read.
  //
  //   phase  instrument table  account table  instrument staging  account staging  compares
  //   0      report read       command read   -                   command read      order keys
  //   1      order read        order read     order read          order read        report, command
  //   2      command           command write  command             stage             command
  //   3      drain write       drain write    drain read          drain read        command
  //
  // Order rows are published at phase 3 from the phase 1 reads. The report multiplier is held at
  // phase 2. Done comes at phase 2 for an account read and a write, at phase 3 for a stage and at
  // phase 0 for an instrument read, so reads and stages are issued a cycle ahead of it.
  // verilator lint_off UNUSEDSIGNAL
  logic [PHASE_WIDTH-1:0] phase;  // for the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic [     PHASES-1:0] phase_one_hot;

  logic                   phase_0;
  logic                   phase_1;
  logic                   phase_2;
  logic                   phase_3;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_q        (phase),
      .phase_one_hot_q(phase_one_hot)
  );

  assign phase_0 = phase_one_hot[PHASE_ORDER_READ];
  assign phase_1 = phase_one_hot[PHASE_REPORT_READ];
  assign phase_2 = phase_one_hot[PHASE_ORDER_WRITE];
  assign phase_3 = phase_one_hot[PHASE_REPORT_WRITE];

  // LANE KEYS
  // The lane records hold their keys and kind for the whole window.
  // verilator lint_off UNUSEDSIGNAL
  lane_t order_lane;  // keys and kind only
  lane_t report_lane;  // instrument and kind only
  // verilator lint_on UNUSEDSIGNAL
  logic order_instrument_read;
  logic order_account_read;
  logic report_instrument_read;
  logic [INSTRUMENT_INDEX_WIDTH-1:0] order_instrument;
  logic [ACCOUNT_INDEX_WIDTH-1:0] order_account;
  logic [INSTRUMENT_INDEX_WIDTH-1:0] report_instrument;

  assign order_lane = ingress_all_order_w1;
  assign report_lane = ingress_all_report_w1;
  assign order_instrument_read = order_lane.kind != EVENT_NONE &&
      order_lane.instrument < INSTRUMENT_LIMIT;
  assign order_account_read = order_lane.kind != EVENT_NONE && order_lane.account < ACCOUNT_LIMIT;
  assign report_instrument_read = report_lane.kind == EVENT_REPORT &&
      report_lane.instrument < INSTRUMENT_LIMIT;
  assign order_instrument = order_lane.instrument[INSTRUMENT_INDEX_WIDTH-1:0];
  assign order_account = order_lane.account[ACCOUNT_INDEX_WIDTH-1:0];
  assign report_instrument = report_lane.instrument[INSTRUMENT_INDEX_WIDTH-1:0];

  // COMMAND DECODE
  // verilator lint_off UNUSEDSIGNAL
  table_request_t request;  // rows above the table depth are refused by the register block
  // verilator lint_on UNUSEDSIGNAL
  logic command_pending_q;
  logic command_pending_d;
  logic command_ours;
  logic command_account;
  logic command_read;
  logic command_write;
  logic command_stage;
  logic command_waiting;
  logic command_in_slot;
  logic command_issue;
  logic [KEY_WIDTH-1:0] command_key;

  assign request = regs_tables_request;
  assign command_ours = request.table_id inside {TABLE_INSTRUMENT, TABLE_ACCOUNT};
  assign command_account = request.table_id == TABLE_ACCOUNT;
  assign command_read = request.command == COMMAND_READ;
  assign command_write = request.command == COMMAND_WRITE;
  assign command_stage = request.command == COMMAND_STAGE;
  assign command_key = {command_account, request.row[KEY_ROW_WIDTH-1:0]};

  // Reads and stages are issued from the cycle of valid on, one cycle ahead of their done. A write
  // is issued in its done cycle, which is never the cycle of valid.
  assign command_waiting = command_pending_q || (request.valid && command_ours && !command_write);

  // Account reads at phase 0, everything else at phase 2.
  assign command_in_slot = command_read && command_account ? phase_0 : phase_2;
  assign command_issue = command_waiting && command_in_slot && !regs_all_init_active_q;

  assign command_pending_d = !command_issue &&
      (command_pending_q || (request.valid && command_ours));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_pending_q <= 1'b0;
    else command_pending_q <= command_pending_d;
  end

  // STAGING BANKS
  // The register block owns the bank roles and flips them at the end of a commit cycle. The commit
  // itself is registered here, so the bank that has just become open is emptied one cycle late.
  // Its tags were all removed by the drainer, and its count is not read at phase 0.
  logic open_bank;
  logic active_bank;
  logic commit_q;
  logic [BANKS-1:0][LOOKUPS-1:0][STAGING_ROWS-1:0] bank_match_q;
  logic [BANKS-1:0][KEY_WIDTH-1:0] bank_read_key;
  logic [BANKS-1:0][COUNT_WIDTH-1:0] bank_fill_count;
  logic [LOOKUPS-1:0][KEY_WIDTH-1:0] lookup_key;
  logic [BANKS-1:0] bank_insert;
  logic [BANKS-1:0] bank_remove;
  logic [BANKS-1:0] bank_clear;
  logic [COUNT_WIDTH-1:0] drain_read_slot_q;
  logic [SLOT_WIDTH-1:0] drain_slot_q;
  logic [KEY_WIDTH-1:0] drain_key_q;
  logic drain_write;
  logic stage_insert_q;

  assign open_bank   = regs_tables_open_bank_q;
  assign active_bank = !open_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_q <= 1'b0;
    else commit_q <= request.commit;
  end

  assign lookup_key[PORT_LANE] = phase_0 ? {1'b0, KEY_ROW_WIDTH'(order_instrument)} :
      {1'b0, KEY_ROW_WIDTH'(report_instrument)};
  // The command key is compared in the cycle before valid too. The register block writes row and
  // table before the command, so the key is already in place there.
  assign lookup_key[PORT_SHARED] = phase_0 ? {1'b1, KEY_ROW_WIDTH'(order_account)} : command_key;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    erd_staging_bank #(
        .ROWS     (STAGING_ROWS),
        .KEY_WIDTH(KEY_WIDTH),
        .LOOKUPS  (LOOKUPS)
    ) u_staging_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .lookup_key    (lookup_key),
        .lookup_match_q(bank_match_q[bank]),
        .insert_valid  (bank_insert[bank]),
        .insert_key    (command_key),
        .clear         (bank_clear[bank]),
        .read_slot     (drain_read_slot_q[SLOT_WIDTH-1:0]),
        .read_key      (bank_read_key[bank]),
        .remove_valid  (bank_remove[bank]),
        .remove_slot   (drain_slot_q),
        .fill_count    (bank_fill_count[bank])
    );

    assign bank_insert[bank] = bank == int'(open_bank) && stage_insert_q;
    assign bank_remove[bank] = bank == int'(active_bank) && drain_write;
    assign bank_clear[bank]  = bank == int'(open_bank) && commit_q;
  end

  // MATCHED SLOTS
  // Matches are one cycle old. Bank roles change only at phase 3, and only when the active bank
  // has drained, so a match taken at phase 3 and used at phase 0 still names the right row.
  function automatic logic [SLOT_WIDTH-1:0] slot_of(input logic [STAGING_ROWS-1:0] match);
    slot_of = '0;
    for (int slot = 0; slot < STAGING_ROWS; slot++) begin
      if (match[slot]) slot_of |= SLOT_WIDTH'(slot);
    end
  endfunction

  logic [LOOKUPS-1:0] active_hit;
  logic [LOOKUPS-1:0][STAGING_ADDRESS_WIDTH-1:0] active_address;
  logic command_open_hit;
  logic [SLOT_WIDTH-1:0] command_open_slot;
  logic command_staged;
  logic [STAGING_ADDRESS_WIDTH-1:0] command_staging_address;

  for (genvar port = 0; port < LOOKUPS; port++) begin : g_active
    assign active_hit[port] = |bank_match_q[active_bank][port];
    assign active_address[port] = {active_bank, slot_of(bank_match_q[active_bank][port])};
  end

  // Register reads take the open bank first, then the active bank, then the array.
  assign command_open_hit = |bank_match_q[open_bank][PORT_SHARED];
  assign command_staged = command_open_hit || active_hit[PORT_SHARED];
  assign command_open_slot = slot_of(bank_match_q[open_bank][PORT_SHARED]);
  assign command_staging_address = command_open_hit ? {open_bank, command_open_slot} :
      active_address[PORT_SHARED];

  // STAGE
  // Written to the staging RAM at phase 2, tag inserted and done at phase 3.
  logic [COUNT_WIDTH-1:0] open_fill_count;
  logic stage_issue;
  logic stage_full;
  logic stage_write;
  logic [STAGING_ADDRESS_WIDTH-1:0] stage_address;
  logic stage_refused_q;

  assign open_fill_count = bank_fill_count[open_bank];
  assign stage_issue = command_issue && command_stage;
  assign stage_full = !command_open_hit && open_fill_count == BANK_FULL;
  assign stage_write = stage_issue && !stage_full;
  assign stage_address = command_open_hit ? command_staging_address :
      {open_bank, open_fill_count[SLOT_WIDTH-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_refused_q <= 1'b0;
      stage_insert_q  <= 1'b0;
    end else begin
      stage_refused_q <= stage_issue && stage_full;
      stage_insert_q  <= stage_write && !command_open_hit;
    end
  end

  // STAGED MULTIPLIERS
  // The report lane reads its instrument in the same phase as the order lane, so it cannot share
  // the staging RAM. It uses the only field it needs from this copy.
  // verilator lint_off UNUSEDSIGNAL
  instrument_row_t request_instrument;  // multiplier only
  // verilator lint_on UNUSEDSIGNAL
  logic [STAGING_DEPTH-1:0][MULTIPLIER_WIDTH-1:0] staged_multiplier_q;
  logic [MULTIPLIER_WIDTH-1:0] report_staged_multiplier;

  assign request_instrument = request.data[INSTRUMENT_ROW_WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (stage_write && !command_account) begin
      staged_multiplier_q[stage_address] <= request_instrument.multiplier;
    end
  end

  always_comb begin
    report_staged_multiplier = '0;
    for (int slot = 0; slot < STAGING_ROWS; slot++) begin
      if (bank_match_q[active_bank][PORT_LANE][slot]) begin
        report_staged_multiplier |= staged_multiplier_q[{active_bank, SLOT_WIDTH'(slot)}];
      end
    end
  end

  // DRAINER
  // The active bank drains in slot order, one row per window. A row is read from staging at
  // phase 3, captured at phase 1 and written to its table at the next phase 3, in the cycle that
  // removes its tag.
  logic [COUNT_WIDTH-1:0] active_fill_count;
  logic [KEY_WIDTH-1:0] drain_read_key;
  logic drain_read;
  logic [READ_LATENCY-1:0] drain_read_q;
  logic drain_buffer_valid_q;
  logic [CONFIG_ROW_WIDTH-1:0] drain_buffer_q;
  logic drain_key_account;
  logic [KEY_ROW_WIDTH-1:0] drain_key_row;
  logic [COUNT_WIDTH-1:0] drain_read_slot_d;
  logic [READ_LATENCY-1:0] drain_read_d;
  logic drain_buffer_valid_d;
  logic draining_q;
  logic draining_after_commit_q;

  assign active_fill_count = bank_fill_count[active_bank];
  assign drain_read_key = bank_read_key[active_bank];
  assign drain_read = phase_3 && !regs_all_init_active_q && drain_read_slot_q < active_fill_count;
  assign drain_write = phase_3 && drain_buffer_valid_q;
  assign drain_key_account = drain_key_q[KEY_WIDTH-1];
  assign drain_key_row = drain_key_q[KEY_ROW_WIDTH-1:0];

  assign drain_read_slot_d = commit_q ? '0 : drain_read_slot_q + COUNT_WIDTH'(drain_read);
  assign drain_read_d = {drain_read_q[READ_LATENCY-2:0], drain_read};
  assign drain_buffer_valid_d = drain_read_q[READ_LATENCY-1] ||
      (drain_buffer_valid_q && !drain_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_read_slot_q <= '0;
      drain_read_q <= '0;
      drain_buffer_valid_q <= 1'b0;
    end else begin
      drain_read_slot_q <= drain_read_slot_d;
      drain_read_q <= drain_read_d;
      drain_buffer_valid_q <= drain_buffer_valid_d;
    end
  end

  // DRAINING
  // A commit reaches the drainer a cycle late, so draining is registered for both outcomes of a
  // commit in this cycle. After one, the bank that is open now drains the rows it holds.
  // The last row stops counting as draining in the cycle of its table write, as a COMMIT there
  // only clears the tags and the write still lands before any later read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
      draining_after_commit_q <= 1'b0;
    end else begin
      draining_q <= drain_read_slot_d < active_fill_count || |drain_read_d ||
          (drain_buffer_valid_d && !phase_2);
      draining_after_commit_q <= (open_fill_count != '0 && !commit_q) || stage_insert_q;
    end
  end

  // STAGING RAMS
  logic instrument_staging_enable;
  logic instrument_staging_write;
  logic [STAGING_ADDRESS_WIDTH-1:0] instrument_staging_address;
  logic [INSTRUMENT_ROW_WIDTH-1:0] instrument_staging_data;
  logic account_staging_enable;
  logic account_staging_write;
  logic [STAGING_ADDRESS_WIDTH-1:0] account_staging_address;
  logic [ACCOUNT_ROW_WIDTH-1:0] account_staging_data;
  logic [STAGING_ADDRESS_WIDTH-1:0] drain_staging_address;

  assign drain_staging_address = {active_bank, drain_read_slot_q[SLOT_WIDTH-1:0]};

  always_comb begin
    instrument_staging_enable  = 1'b0;
    instrument_staging_write   = 1'b0;
    instrument_staging_address = active_address[PORT_LANE];
    if (phase_1) begin
      instrument_staging_enable = order_instrument_read && active_hit[PORT_LANE];
    end else if (phase_2) begin
      if (command_stage) begin
        instrument_staging_enable  = stage_write && !command_account;
        instrument_staging_write   = 1'b1;
        instrument_staging_address = stage_address;
      end else begin
        instrument_staging_enable  = command_issue && !command_account && command_staged;
        instrument_staging_address = command_staging_address;
      end
    end else if (phase_3) begin
      instrument_staging_enable  = drain_read && !drain_read_key[KEY_WIDTH-1];
      instrument_staging_address = drain_staging_address;
    end
  end

  always_comb begin
    account_staging_enable  = 1'b0;
    account_staging_write   = 1'b0;
    account_staging_address = active_address[PORT_SHARED];
    if (phase_0) begin
      account_staging_enable  = command_issue && command_staged;
      account_staging_address = command_staging_address;
    end else if (phase_1) begin
      account_staging_enable = order_account_read && active_hit[PORT_SHARED];
    end else if (phase_2) begin
      account_staging_enable  = stage_write && command_account;
      account_staging_write   = 1'b1;
      account_staging_address = stage_address;
    end else if (phase_3) begin
      account_staging_enable  = drain_read && drain_read_key[KEY_WIDTH-1];
      account_staging_address = drain_staging_address;
    end
  end

  erd_sram_sp #(
      .DEPTH(STAGING_DEPTH),
      .WIDTH(INSTRUMENT_ROW_WIDTH)
  ) u_instrument_staging (
      .clk           (clk),
      .ram_enable    (instrument_staging_enable),
      .ram_write     (instrument_staging_write),
      .ram_address   (instrument_staging_address),
      .ram_write_data(request.data[INSTRUMENT_ROW_WIDTH-1:0]),
      .ram_read_data (instrument_staging_data)
  );

  erd_sram_sp #(
      .DEPTH(STAGING_DEPTH),
      .WIDTH(ACCOUNT_ROW_WIDTH)
  ) u_account_staging (
      .clk           (clk),
      .ram_enable    (account_staging_enable),
      .ram_write     (account_staging_write),
      .ram_address   (account_staging_address),
      .ram_write_data(request.data[ACCOUNT_ROW_WIDTH-1:0]),
      .ram_read_data (account_staging_data)
  );

  always_ff @(posedge clk) begin
    if (drain_read) begin
      drain_key_q  <= drain_read_key;
      drain_slot_q <= drain_read_slot_q[SLOT_WIDTH-1:0];
    end
    if (drain_read_q[READ_LATENCY-1]) begin
      drain_buffer_q <= drain_key_account ? CONFIG_ROW_WIDTH'(account_staging_data) :
          CONFIG_ROW_WIDTH'(instrument_staging_data);
    end
  end

  // TABLE RAMS
  // Init owns every slot while it runs.
  logic instrument_enable;
  logic instrument_write;
  logic [INSTRUMENT_INDEX_WIDTH-1:0] instrument_address;
  logic [INSTRUMENT_ROW_WIDTH-1:0] instrument_write_data;
  logic [INSTRUMENT_ROW_WIDTH-1:0] instrument_data;
  logic account_enable;
  logic account_write;
  logic [ACCOUNT_INDEX_WIDTH-1:0] account_address;
  logic [ACCOUNT_ROW_WIDTH-1:0] account_write_data;
  logic [ACCOUNT_ROW_WIDTH-1:0] account_data;

  always_comb begin
    instrument_enable = 1'b0;
    instrument_write = 1'b0;
    instrument_address = order_instrument;
    instrument_write_data = '0;
    if (regs_all_init_active_q) begin
      instrument_enable  = 32'(regs_all_init_row_q) < INSTRUMENTS;
      instrument_write   = 1'b1;
      instrument_address = INSTRUMENT_INDEX_WIDTH'(regs_all_init_row_q);
    end else if (phase_0) begin
      instrument_enable  = report_instrument_read;
      instrument_address = report_instrument;
    end else if (phase_1) begin
      instrument_enable = order_instrument_read;
    end else if (phase_2) begin
      instrument_enable = command_issue && !command_account && !command_stage;
      instrument_write = command_write;
      instrument_address = request.row[INSTRUMENT_INDEX_WIDTH-1:0];
      instrument_write_data = request.data[INSTRUMENT_ROW_WIDTH-1:0];
    end else begin
      instrument_enable = drain_write && !drain_key_account;
      instrument_write = 1'b1;
      instrument_address = INSTRUMENT_INDEX_WIDTH'(drain_key_row);
      instrument_write_data = drain_buffer_q[INSTRUMENT_ROW_WIDTH-1:0];
    end
  end

  always_comb begin
    account_enable = 1'b0;
    account_write = 1'b0;
    account_address = order_account;
    account_write_data = '0;
    if (regs_all_init_active_q) begin
      account_enable  = 32'(regs_all_init_row_q) < ACCOUNTS;
      account_write   = 1'b1;
      account_address = ACCOUNT_INDEX_WIDTH'(regs_all_init_row_q);
    end else if (phase_0) begin
      account_enable  = command_issue;
      account_address = request.row[ACCOUNT_INDEX_WIDTH-1:0];
    end else if (phase_1) begin
      account_enable = order_account_read;
    end else if (phase_2) begin
      account_enable = command_issue && command_account && command_write;
      account_write = 1'b1;
      account_address = request.row[ACCOUNT_INDEX_WIDTH-1:0];
      account_write_data = request.data[ACCOUNT_ROW_WIDTH-1:0];
    end else begin
      account_enable = drain_write && drain_key_account;
      account_write = 1'b1;
      account_address = ACCOUNT_INDEX_WIDTH'(drain_key_row);
      account_write_data = drain_buffer_q[ACCOUNT_ROW_WIDTH-1:0];
    end
  end

  erd_sram_sp #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(INSTRUMENT_ROW_WIDTH)
  ) u_instrument_ram (
      .clk           (clk),
      .ram_enable    (instrument_enable),
      .ram_write     (instrument_write),
      .ram_address   (instrument_address),
      .ram_write_data(instrument_write_data),
      .ram_read_data (instrument_data)
  );

  erd_sram_sp #(
      .DEPTH(ACCOUNTS),
      .WIDTH(ACCOUNT_ROW_WIDTH)
  ) u_account_ram (
      .clk           (clk),
      .ram_enable    (account_enable),
      .ram_write     (account_write),
      .ram_address   (account_address),
      .ram_write_data(account_write_data),
      .ram_read_data (account_data)
  );

  // ORDER LANE
  // Read at phase 1 and published at phase 3, so the rows stay constant for the whole next window.
  logic order_instrument_staged_q;
  logic order_account_staged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_instrument_staged_q <= 1'b0;
      order_account_staged_q <= 1'b0;
    end else if (phase_1) begin
      order_instrument_staged_q <= active_hit[PORT_LANE];
      order_account_staged_q <= active_hit[PORT_SHARED];
    end
  end

  always_ff @(posedge clk) begin
    if (phase_3) begin
      if (!order_instrument_read) tables_all_order_instrument_w2 <= '0;
      else if (order_instrument_staged_q) tables_all_order_instrument_w2 <= instrument_staging_data;
      else tables_all_order_instrument_w2 <= instrument_data;

      if (!order_account_read) tables_all_order_account_w2 <= '0;
      else if (order_account_staged_q) tables_all_order_account_w2 <= account_staging_data;
      else tables_all_order_account_w2 <= account_data;
    end
  end

  // REPORT LANE
  // Only the multiplier of the report's instrument is used downstream, so only it is carried.
  // verilator lint_off UNUSEDSIGNAL
  instrument_row_t report_table_row;  // multiplier only
  // verilator lint_on UNUSEDSIGNAL
  logic [MULTIPLIER_WIDTH-1:0] report_multiplier_q;
  logic [MULTIPLIER_WIDTH-1:0] report_multiplier_w2;

  assign report_table_row = instrument_data;

  always_ff @(posedge clk) begin
    if (phase_2) begin
      if (!report_instrument_read) report_multiplier_q <= '0;
      else if (active_hit[PORT_LANE]) report_multiplier_q <= report_staged_multiplier;
      else report_multiplier_q <= report_table_row.multiplier;
    end
    if (phase_3) report_multiplier_w2 <= report_multiplier_q;
  end

  always_comb begin
    tables_all_report_instrument_w2 = '0;
    tables_all_report_instrument_w2.multiplier = report_multiplier_w2;
  end

  // REGISTER REPLY
  // Done is registered a cycle ahead. A write is issued at the next phase 2, a stage is done in the
  // cycle after its issue and a read two cycles after it. The read row follows done by one cycle.
  logic [READ_LATENCY-1:0] read_issue_q;
  logic read_staged_q;
  logic read_done;
  logic write_issue_next;
  logic done_q;
  logic [CONFIG_ROW_WIDTH-1:0] read_row;
  logic [CONFIG_ROW_WIDTH-1:0] read_row_q;

  assign read_done = read_issue_q[READ_LATENCY-1];
  assign write_issue_next = command_pending_d && command_write && phase_1 &&
      !regs_all_init_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q <= '0;
      read_staged_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      read_issue_q <= {read_issue_q[READ_LATENCY-2:0], command_issue && command_read};
      if (command_issue) read_staged_q <= command_staged;
      done_q <= write_issue_next || stage_issue || read_issue_q[READ_LATENCY-2];
    end
  end

  always_comb begin
    if (command_account) begin
      read_row = CONFIG_ROW_WIDTH'(read_staged_q ? account_staging_data : account_data);
    end else begin
      read_row = CONFIG_ROW_WIDTH'(read_staged_q ? instrument_staging_data : instrument_data);
    end
  end

  always_ff @(posedge clk) begin
    if (read_done) read_row_q <= read_row;
  end

  assign tables_regs_reply_q = '{
          row: read_row_q,
          draining: draining_q,
          draining_after_commit: draining_after_commit_q,
          error: stage_refused_q,
          done: done_q
      };

endmodule
