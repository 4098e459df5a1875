// Instrument and account configuration tables with two staging banks and their drainer.
module erd_ref_tables
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PHASE_WIDTH-1:0] ingress_all_phase_q,
    input lane_t ingress_all_order_w1,
    input lane_t ingress_all_report_w1,
    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    input  table_request_t  regs_tables_request,
    output table_response_t tables_regs_response,

    output instrument_row_t tables_all_order_instrument_w2,
    output account_row_t    tables_all_order_account_w2,
    output instrument_row_t tables_all_report_instrument_w2
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned LOOKUPS = 2;
  localparam int unsigned PORT_LANE = 0;  // order or report instrument
  localparam int unsigned PORT_SHARED = 1;  // order account at phase 0, commands otherwise
  localparam int unsigned SLOT_WIDTH = $clog2(STAGING_ROWS);
  localparam int unsigned COUNT_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned STAGING_DEPTH = BANKS * STAGING_ROWS;
  localparam int unsigned STAGING_ADDRESS_WIDTH = $clog2(STAGING_DEPTH);
  localparam int unsigned KEY_ROW_WIDTH = INSTRUMENT_INDEX_WIDTH;
  localparam int unsigned KEY_WIDTH = KEY_ROW_WIDTH + 1;  // account-table flag over the row
  localparam int unsigned IMAGE_WIDTH =
      INSTRUMENT_ROW_WIDTH > ACCOUNT_ROW_WIDTH ? INSTRUMENT_ROW_WIDTH : ACCOUNT_ROW_WIDTH;
  localparam int unsigned RESPONSE_WIDTH = TABLE_DATA_WORDS * 32;

  localparam logic [COUNT_WIDTH-1:0] BANK_FULL = COUNT_WIDTH'(STAGING_ROWS);
  localparam logic [INSTRUMENT_FIELD_WIDTH-1:0] INSTRUMENT_LIMIT =
      INSTRUMENT_FIELD_WIDTH'(INSTRUMENTS);
  localparam logic [ACCOUNT_FIELD_WIDTH-1:0] ACCOUNT_LIMIT = ACCOUNT_FIELD_WIDTH'(ACCOUNTS);

  if (ACCOUNT_INDEX_WIDTH > KEY_ROW_WIDTH) begin : g_bad_key
    $error("staging key row field is narrower than an account index");
  end

  // SLOTS
  logic slot_order;
  logic slot_report;
  logic slot_drain;
  logic slot_register;

  assign slot_order = ingress_all_phase_q == PHASE_ORDER_READ;
  assign slot_report = ingress_all_phase_q == PHASE_REPORT_READ;
  assign slot_drain = ingress_all_phase_q == PHASE_ORDER_WRITE;
  assign slot_register = ingress_all_phase_q == PHASE_REPORT_WRITE;

  // LANE KEYS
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
  logic command_account;
  logic command_read;
  logic command_write;
  logic command_stage;
  logic command_in_slot;
  logic command_execute;
  logic [KEY_WIDTH-1:0] command_key;

  assign request = regs_tables_request;
  assign command_account = request.table_id == TABLE_ACCOUNT;
  assign command_read = request.command == COMMAND_READ;
  assign command_write = request.command == COMMAND_WRITE;
  assign command_stage = request.command == COMMAND_STAGE;
  assign command_key = {command_account, request.row[KEY_ROW_WIDTH-1:0]};

  // Register reads use phase 1 for accounts and phase 3 for instruments, writes use phase 2.
  always_comb begin
    if (command_read) command_in_slot = command_account ? slot_report : slot_register;
    else if (command_write) command_in_slot = slot_drain;
    else command_in_slot = slot_register;
  end

  assign command_execute = command_pending_q && command_in_slot && !regs_all_init_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending_q <= 1'b0;
    end else if (request.valid && request.table_id inside {TABLE_INSTRUMENT, TABLE_ACCOUNT}) begin
      command_pending_q <= 1'b1;
    end else if (command_execute) begin
      command_pending_q <= 1'b0;
    end
  end

  // STAGING BANKS
  logic open_bank_q;
  logic active_bank;
  logic [BANKS-1:0][LOOKUPS-1:0] bank_hit;
  logic [BANKS-1:0][LOOKUPS-1:0][SLOT_WIDTH-1:0] bank_slot;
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
  logic stage_insert;

  assign active_bank = !open_bank_q;

  assign lookup_key[PORT_LANE] = slot_order ? {1'b0, KEY_ROW_WIDTH'(order_instrument)} :
      {1'b0, KEY_ROW_WIDTH'(report_instrument)};
  assign lookup_key[PORT_SHARED] = slot_order ? {1'b1, KEY_ROW_WIDTH'(order_account)} : command_key;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    erd_staging_bank #(
        .ROWS     (STAGING_ROWS),
        .KEY_WIDTH(KEY_WIDTH),
        .LOOKUPS  (LOOKUPS)
    ) u_staging_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_key  (lookup_key),
        .lookup_hit  (bank_hit[bank]),
        .lookup_slot (bank_slot[bank]),
        .insert_valid(bank_insert[bank]),
        .insert_key  (command_key),
        .clear       (bank_clear[bank]),
        .read_slot   (drain_read_slot_q[SLOT_WIDTH-1:0]),
        .read_key    (bank_read_key[bank]),
        .remove_valid(bank_remove[bank]),
        .remove_slot (drain_slot_q),
        .fill_count  (bank_fill_count[bank])
    );

    assign bank_insert[bank] = bank == int'(open_bank_q) && stage_insert;
    assign bank_remove[bank] = bank == int'(active_bank) && drain_write;
    assign bank_clear[bank]  = bank == int'(active_bank) && request.commit;
  end

  // Lane hits come from the active bank only.
  logic [LOOKUPS-1:0] active_hit;
  logic [LOOKUPS-1:0][STAGING_ADDRESS_WIDTH-1:0] active_address;

  for (genvar port = 0; port < LOOKUPS; port++) begin : g_active
    assign active_hit[port] = bank_hit[active_bank][port];
    assign active_address[port] = {active_bank, bank_slot[active_bank][port]};
  end

  // Register reads take the open bank first, then the active bank, then the array.
  logic command_open_hit;
  logic command_staged;
  logic [STAGING_ADDRESS_WIDTH-1:0] command_staging_address;
  logic [COUNT_WIDTH-1:0] open_fill_count;
  logic stage_full;
  logic stage_write;
  logic [STAGING_ADDRESS_WIDTH-1:0] stage_address;

  assign command_open_hit = bank_hit[open_bank_q][PORT_SHARED];
  assign command_staged = command_open_hit || active_hit[PORT_SHARED];
  assign command_staging_address = command_open_hit ?
      {open_bank_q, bank_slot[open_bank_q][PORT_SHARED]} : active_address[PORT_SHARED];

  assign open_fill_count = bank_fill_count[open_bank_q];
  assign stage_full = !command_open_hit && open_fill_count == BANK_FULL;
  assign stage_write = command_execute && command_stage && !stage_full;
  assign stage_insert = stage_write && !command_open_hit;
  assign stage_address = command_open_hit ? {open_bank_q, bank_slot[open_bank_q][PORT_SHARED]} :
      {open_bank_q, open_fill_count[SLOT_WIDTH-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_bank_q <= 1'b0;
    else if (request.commit) open_bank_q <= !open_bank_q;
  end

  // DRAINER
  // The active bank drains in slot order. A row image is read at phase 2 and written to its table
  // at phase 2 of the next window, in the cycle that removes its tag.
  logic [COUNT_WIDTH-1:0] active_fill_count;
  logic [KEY_WIDTH-1:0] drain_read_key;
  logic drain_read;
  logic drain_capture_q;
  logic drain_buffer_valid_q;
  logic [IMAGE_WIDTH-1:0] drain_buffer_q;
  logic drain_key_account;
  logic [KEY_ROW_WIDTH-1:0] drain_key_row;
  logic draining;

  assign active_fill_count = bank_fill_count[active_bank];
  assign drain_read_key = bank_read_key[active_bank];
  assign drain_read = slot_drain && !regs_all_init_active_q && drain_read_slot_q < active_fill_count;
  assign drain_write = slot_drain && drain_buffer_valid_q;
  assign drain_key_account = drain_key_q[KEY_WIDTH-1];
  assign drain_key_row = drain_key_q[KEY_ROW_WIDTH-1:0];
  assign draining = drain_buffer_valid_q || drain_capture_q ||
      drain_read_slot_q < active_fill_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_read_slot_q <= '0;
      drain_capture_q <= 1'b0;
      drain_buffer_valid_q <= 1'b0;
    end else begin
      if (request.commit) drain_read_slot_q <= '0;
      else if (drain_read) drain_read_slot_q <= drain_read_slot_q + 1'b1;

      drain_capture_q <= drain_read;

      if (drain_capture_q) drain_buffer_valid_q <= 1'b1;
      else if (drain_write) drain_buffer_valid_q <= 1'b0;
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

  always_comb begin
    instrument_staging_enable  = 1'b0;
    instrument_staging_write   = 1'b0;
    instrument_staging_address = active_address[PORT_LANE];
    if (slot_order) begin
      instrument_staging_enable = order_instrument_read && active_hit[PORT_LANE];
    end else if (slot_report) begin
      instrument_staging_enable = report_instrument_read && active_hit[PORT_LANE];
    end else if (slot_drain) begin
      instrument_staging_enable  = drain_read && !drain_read_key[KEY_WIDTH-1];
      instrument_staging_address = {active_bank, drain_read_slot_q[SLOT_WIDTH-1:0]};
    end else if (command_execute && !command_account) begin
      if (command_read) begin
        instrument_staging_enable  = command_staged;
        instrument_staging_address = command_staging_address;
      end else begin
        instrument_staging_enable  = stage_write;
        instrument_staging_write   = 1'b1;
        instrument_staging_address = stage_address;
      end
    end
  end

  always_comb begin
    account_staging_enable  = 1'b0;
    account_staging_write   = 1'b0;
    account_staging_address = active_address[PORT_SHARED];
    if (slot_order) begin
      account_staging_enable = order_account_read && active_hit[PORT_SHARED];
    end else if (slot_drain) begin
      account_staging_enable  = drain_read && drain_read_key[KEY_WIDTH-1];
      account_staging_address = {active_bank, drain_read_slot_q[SLOT_WIDTH-1:0]};
    end else if (command_execute && command_account) begin
      if (command_read) begin
        account_staging_enable  = command_staged;
        account_staging_address = command_staging_address;
      end else begin
        account_staging_enable  = stage_write;
        account_staging_write   = 1'b1;
        account_staging_address = stage_address;
      end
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
    if (drain_capture_q) begin
      drain_buffer_q <= drain_key_account ? IMAGE_WIDTH'(account_staging_data) :
          IMAGE_WIDTH'(instrument_staging_data);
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
    end else if (slot_order) begin
      instrument_enable = order_instrument_read;
    end else if (slot_report) begin
      instrument_enable  = report_instrument_read;
      instrument_address = report_instrument;
    end else if (slot_drain) begin
      instrument_write = 1'b1;
      if (drain_write) begin
        instrument_enable = !drain_key_account;
        instrument_address = INSTRUMENT_INDEX_WIDTH'(drain_key_row);
        instrument_write_data = drain_buffer_q[INSTRUMENT_ROW_WIDTH-1:0];
      end else begin
        instrument_enable = command_execute && !command_account;
        instrument_address = request.row[INSTRUMENT_INDEX_WIDTH-1:0];
        instrument_write_data = request.data[INSTRUMENT_ROW_WIDTH-1:0];
      end
    end else begin
      instrument_enable  = command_execute && !command_account && command_read;
      instrument_address = request.row[INSTRUMENT_INDEX_WIDTH-1:0];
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
    end else if (slot_order) begin
      account_enable = order_account_read;
    end else if (slot_report) begin
      account_enable  = command_execute && command_account && command_read;
      account_address = request.row[ACCOUNT_INDEX_WIDTH-1:0];
    end else if (slot_drain) begin
      account_write = 1'b1;
      if (drain_write) begin
        account_enable = drain_key_account;
        account_address = ACCOUNT_INDEX_WIDTH'(drain_key_row);
        account_write_data = drain_buffer_q[ACCOUNT_ROW_WIDTH-1:0];
      end else begin
        account_enable = command_execute && command_account;
        account_address = request.row[ACCOUNT_INDEX_WIDTH-1:0];
        account_write_data = request.data[ACCOUNT_ROW_WIDTH-1:0];
      end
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
  // Rows are read at phase 0, held at phase 1 and published at the window boundary, so that they
  // stay constant for the whole next window.
  logic order_instrument_read_q;
  logic order_instrument_staged_q;
  logic order_account_read_q;
  logic order_account_staged_q;
  instrument_row_t order_instrument_hold_q;
  account_row_t order_account_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_instrument_read_q <= 1'b0;
      order_instrument_staged_q <= 1'b0;
      order_account_read_q <= 1'b0;
      order_account_staged_q <= 1'b0;
    end else if (slot_order) begin
      order_instrument_read_q <= order_instrument_read;
      order_instrument_staged_q <= active_hit[PORT_LANE];
      order_account_read_q <= order_account_read;
      order_account_staged_q <= active_hit[PORT_SHARED];
    end
  end

  always_ff @(posedge clk) begin
    if (slot_report) begin
      if (!order_instrument_read_q) order_instrument_hold_q <= '0;
      else if (order_instrument_staged_q) order_instrument_hold_q <= instrument_staging_data;
      else order_instrument_hold_q <= instrument_data;

      if (!order_account_read_q) order_account_hold_q <= '0;
      else if (order_account_staged_q) order_account_hold_q <= account_staging_data;
      else order_account_hold_q <= account_data;
    end
  end

  // REPORT LANE
  logic report_instrument_read_q;
  logic report_instrument_staged_q;
  instrument_row_t report_instrument_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_instrument_read_q   <= 1'b0;
      report_instrument_staged_q <= 1'b0;
    end else if (slot_report) begin
      report_instrument_read_q   <= report_instrument_read;
      report_instrument_staged_q <= active_hit[PORT_LANE];
    end
  end

  always_ff @(posedge clk) begin
    if (slot_drain) begin
      if (!report_instrument_read_q) report_instrument_hold_q <= '0;
      else if (report_instrument_staged_q) report_instrument_hold_q <= instrument_staging_data;
      else report_instrument_hold_q <= instrument_data;
    end
  end

  // ROUND W+2 ROWS
  always_ff @(posedge clk) begin
    if (slot_register) begin
      tables_all_order_instrument_w2  <= order_instrument_hold_q;
      tables_all_order_account_w2     <= order_account_hold_q;
      tables_all_report_instrument_w2 <= report_instrument_hold_q;
    end
  end

  // REGISTER READ RESPONSE
  logic read_data_q;
  logic read_staged_q;
  logic [RESPONSE_WIDTH-1:0] read_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q   <= 1'b0;
      read_staged_q <= 1'b0;
    end else begin
      read_data_q <= command_execute && command_read;
      if (command_execute) read_staged_q <= command_staged;
    end
  end

  always_comb begin
    if (command_account) begin
      read_row = RESPONSE_WIDTH'(read_staged_q ? account_staging_data : account_data);
    end else begin
      read_row = RESPONSE_WIDTH'(read_staged_q ? instrument_staging_data : instrument_data);
    end
  end

  assign tables_regs_response = '{
          data: read_data_q ? read_row : '0,
          draining: draining,
          open_bank: open_bank_q,
          error: command_execute && command_stage && stage_full,
          done: (command_execute && !command_read) || read_data_q
      };

endmodule
