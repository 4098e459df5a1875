// Register block: control, shadow configuration, commit, kill writes and the table window.
module erd_regs
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [              31:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [REG_ADDR_WIDTH-1:0] s_axil_araddr,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [              31:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,

    // CONTROL
    output logic                                 regs_all_init_active_q,
    output logic            [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    output logic                                 regs_all_enable_q,
    output logic            [   EPOCH_WIDTH-1:0] regs_all_epoch_q,
    output session_config_t [      SESSIONS-1:0] regs_all_session_q,
    output global_config_t                       regs_all_global_q,
    output logic                                 regs_ingress_open_q,

    // STATE TABLE ACCESS
    output logic                              regs_ingress_access_valid,
    output access_t                           regs_ingress_access,
    input  logic                              s_report_tvalid,
    input  logic                              ingress_all_slot_idle_q,
    output logic    [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,
    input  logic                              otable_regs_read_valid_a1,
    input  logic    [  ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_a1,
    input  logic                              expo_regs_read_valid_a1,
    input  logic    [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_a1,

    // KILL
    output logic                            regs_kill_write_valid,
    output kill_e                           regs_kill_write_level,
    output logic  [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index,
    output logic                            regs_kill_write_value,
    output logic  [           SESSIONS-1:0] regs_kill_write_mask,
    input  logic                            kill_all_global_q,
    input  logic  [           SESSIONS-1:0] kill_all_session_q,
    input  logic  [           ACCOUNTS-1:0] kill_all_account_q,
    input  logic                            kill_regs_walking_q,

    // COUNTERS
    output logic [ 7:0] regs_audit_counter_index,
    input  logic [31:0] audit_regs_counter_value,

    // REFERENCE TABLES
    output table_request_t  regs_tables_request,
    output logic            regs_tables_open_bank_q,
    input  table_reply_t    tables_regs_reply_q,
    input  price_response_t price_regs_response
);


  localparam int unsigned WORD_WIDTH = 32;
  localparam int unsigned WORD_BYTES = WORD_WIDTH / 8;
  localparam int unsigned WINDOW_WIDTH = TABLE_DATA_WORDS * WORD_WIDTH;
  localparam int unsigned TABLE_ID_WIDTH = $bits(table_e);
  localparam int unsigned COMMAND_WIDTH = $bits(table_command_e);
  localparam int unsigned TABLE_ROW_WIDTH = TABLE_ROW_WAY + WAY_WIDTH;
  localparam int unsigned DATA_WORD_WIDTH = $clog2(TABLE_DATA_WORDS);
  localparam int unsigned SESSION_LSB = $clog2(SESSION_CONFIG_STRIDE);
  localparam int unsigned SESSION_FIELD_LSB = 0;
  localparam int unsigned ROW_LIMIT_WIDTH = 32;

  localparam logic [INIT_ROW_WIDTH-1:0] INIT_LAST_ROW = INIT_ROW_WIDTH'(INIT_ROWS - 1);
  localparam logic [REG_ADDR_WIDTH-1:0] DATA_SPAN = REG_ADDR_WIDTH'(TABLE_DATA_WORDS * WORD_BYTES);
  localparam logic [REG_ADDR_WIDTH-1:0] SESSION_SPAN =
      REG_ADDR_WIDTH'(SESSIONS * SESSION_CONFIG_STRIDE);
  localparam logic [REG_ADDR_WIDTH-1:0] COUNTER_LAST = REG_MALFORMED_REPORTS - REG_REASON_COUNT;
  localparam logic [ACCOUNT_FIELD_WIDTH-1:0] ACCOUNT_LIMIT = ACCOUNT_FIELD_WIDTH'(ACCOUNTS);

  // An access applies in the fourth window after the one that takes it and lands in the fifth.
  localparam int unsigned ACCESS_WINDOWS = 5;
  localparam int unsigned WINDOW_COUNT_WIDTH = $clog2(
      ACCESS_WAIT_WINDOWS > ACCESS_WINDOWS ? ACCESS_WAIT_WINDOWS : ACCESS_WINDOWS
  );
  localparam logic [WINDOW_COUNT_WIDTH-1:0] LAST_OFFER =
      WINDOW_COUNT_WIDTH'(ACCESS_WAIT_WINDOWS - 1);
  localparam logic [WINDOW_COUNT_WIDTH-1:0] LAST_LOOP_WINDOW =
      WINDOW_COUNT_WIDTH'(ACCESS_WINDOWS - 1);

  // Command engine states
  localparam logic [2:0] ENGINE_IDLE = 3'd0;
  localparam logic [2:0] ENGINE_TABLE = 3'd1;  // config table command at the tables
  localparam logic [2:0] ENGINE_ACCESS = 3'd2;  // state access waiting for an idle report slot
  localparam logic [2:0] ENGINE_LOOP = 3'd3;  // state access travelling through the loop
  localparam logic [2:0] ENGINE_COMMIT = 3'd4;  // commit waiting for the window boundary

  // LOCAL PHASE
  // verilator lint_off UNUSEDSIGNAL  // the encoded phase is read by the bound checker only
  logic [PHASE_WIDTH-1:0] phase_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [     PHASES-1:0] phase_one_hot_q;
  logic                   window_end;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_q        (phase_q),
      .phase_one_hot_q(phase_one_hot_q)
  );

  assign window_end = phase_one_hot_q[PHASE_REPORT_WRITE];

  // AXI4-LITE FRONT END
  logic                      write_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [REG_ADDR_WIDTH-1:0] write_address;  // byte offset within a word ignored
  // verilator lint_on UNUSEDSIGNAL
  logic [    WORD_WIDTH-1:0] write_data;
  logic                      write_done;
  logic                      write_error;
  logic                      write_valid_next;
  // verilator lint_off UNUSEDSIGNAL
  logic [REG_ADDR_WIDTH-1:0] write_address_next;  // byte offset within a word ignored
  // verilator lint_on UNUSEDSIGNAL
  logic [    WORD_WIDTH-1:0] write_data_next;
  logic                      read_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [REG_ADDR_WIDTH-1:0] read_address;  // byte offset within a word ignored
  // verilator lint_on UNUSEDSIGNAL
  logic                      read_done;
  logic [    WORD_WIDTH-1:0] read_value;

  erd_axil_slave #(
      .ADDR_WIDTH(REG_ADDR_WIDTH)
  ) u_axil_slave (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .write_valid       (write_valid),
      .write_address     (write_address),
      .write_data        (write_data),
      .write_done        (write_done),
      .write_error       (write_error),
      .write_valid_next  (write_valid_next),
      .write_address_next(write_address_next),
      .write_data_next   (write_data_next),
      .read_valid        (read_valid),
      .read_address      (read_address),
      .read_done         (read_done),
      .read_data         (read_value)
  );

  // INIT SEQUENCER
  logic init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_all_init_active_q <= 1'b1;
      regs_all_init_row_q <= '0;
      regs_ingress_open_q <= 1'b0;
    end else if (regs_all_init_active_q) begin
      regs_all_init_row_q <= regs_all_init_row_q + 1'b1;
      if (regs_all_init_row_q == INIT_LAST_ROW) begin
        regs_all_init_active_q <= 1'b0;
        regs_ingress_open_q <= 1'b1;
      end
    end
  end

  assign init_done = !regs_all_init_active_q;

  // WRITE DECODE
  logic [     REG_ADDR_WIDTH-1:0] write_word;
  logic [     REG_ADDR_WIDTH-1:0] write_data_offset;
  logic [     REG_ADDR_WIDTH-1:0] write_session_offset;
  logic                           write_data_hit;
  logic                           write_session_hit;
  logic [    DATA_WORD_WIDTH-1:0] write_data_word;
  logic [SESSION_INDEX_WIDTH-1:0] write_session;
  logic [        SESSION_LSB-1:0] write_session_field;

  assign write_word = {write_address[REG_ADDR_WIDTH-1:2], 2'b00};
  assign write_data_offset = write_word - REG_TABLE_DATA;
  assign write_session_offset = write_word - REG_SESSION_CONFIG;
  assign write_data_hit = write_data_offset < DATA_SPAN;
  assign write_session_hit = write_session_offset < SESSION_SPAN;
  assign write_data_word = write_data_offset[2+:DATA_WORD_WIDTH];
  assign write_session = write_session_offset[SESSION_LSB+:SESSION_INDEX_WIDTH];
  assign write_session_field = write_session_offset[SESSION_FIELD_LSB+:SESSION_LSB];

  logic write_control;
  logic write_kill_index;
  logic write_select;
  logic write_row;
  logic write_age_low;
  logic write_age_high;
  logic write_session_config;
  logic write_commit;
  logic write_command;

  assign write_control = write_valid && write_word == REG_CONTROL;
  assign write_kill_index = write_valid && write_word == REG_KILL_ACCOUNT_INDEX;
  assign write_select = write_valid && write_word == REG_TABLE_SELECT;
  assign write_row = write_valid && write_word == REG_TABLE_ROW;
  assign write_age_low = write_valid && write_word == REG_REF_MAX_AGE_LO;
  assign write_age_high = write_valid && write_word == REG_REF_MAX_AGE_HI;
  assign write_session_config = write_valid && write_session_hit;
  assign write_commit = write_valid && write_word == REG_COMMIT && write_data[0];
  assign write_command = write_valid && write_word == REG_TABLE_COMMAND;

  // PLAIN REGISTERS
  logic           [ACCOUNT_FIELD_WIDTH-1:0] kill_account_index_q;
  logic           [     TABLE_ID_WIDTH-1:0] table_select_q;
  logic           [    TABLE_ROW_WIDTH-1:0] table_row_q;
  global_config_t                           global_shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_all_enable_q <= 1'b0;
      kill_account_index_q <= '0;
      table_select_q <= '0;
      table_row_q <= '0;
      global_shadow_q <= '0;
    end else begin
      if (write_control) regs_all_enable_q <= write_data[CONTROL_ENABLE];
      if (write_kill_index) kill_account_index_q <= write_data[ACCOUNT_FIELD_WIDTH-1:0];
      if (write_select) table_select_q <= write_data[TABLE_ID_WIDTH-1:0];
      if (write_row) table_row_q <= write_data[TABLE_ROW_WIDTH-1:0];
      if (write_age_low) global_shadow_q.ref_max_age[31:0] <= write_data;
      if (write_age_high) global_shadow_q.ref_max_age[63:32] <= write_data;
    end
  end

  // SESSION SHADOW
  // Every field has its own enable, so a write never reads back the rest of its session.
  session_config_t [SESSIONS-1:0] session_shadow_q;
  logic            [SESSIONS-1:0] session_selected;
  logic                           write_enabled_field;
  logic                           write_rate_field;
  logic                           write_burst_field;

  assign session_selected = SESSIONS'(write_session_config) << write_session;
  assign write_enabled_field = write_session_field == SESSION_LSB'(SESSION_CONFIG_ENABLE);
  assign write_rate_field = write_session_field == SESSION_LSB'(SESSION_CONFIG_RATE);
  assign write_burst_field = write_session_field == SESSION_LSB'(SESSION_CONFIG_BURST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_shadow_q <= '0;
    end else begin
      for (int session = 0; session < SESSIONS; session++) begin
        if (session_selected[session] && write_enabled_field) begin
          session_shadow_q[session].enabled <= write_data[0];
        end
        if (session_selected[session] && write_rate_field) begin
          session_shadow_q[session].rate <= write_data[RATE_WIDTH-1:0];
        end
        if (session_selected[session] && write_burst_field) begin
          session_shadow_q[session].burst <= write_data[BURST_WIDTH-1:0];
        end
      end
    end
  end

  // COMMAND CHECKS
  // The front end holds the written word until its response is taken, so a running command is
  // read from there and not copied.
  table_e table_select;
  table_command_e command;
  logic [ROW_LIMIT_WIDTH-1:0] row_limit;
  logic row_in_range;
  logic config_table;
  logic staged_table;
  logic command_known;
  logic command_refused;
  logic commit_fire_q;
  logic draining;

  assign table_select = table_e'(table_select_q);
  assign command = table_command_e'(write_data[COMMAND_WIDTH-1:0]);

  // The tables register draining for both outcomes of a commit in the cycle before.
  assign draining = commit_fire_q ? tables_regs_reply_q.draining_after_commit :
      tables_regs_reply_q.draining;

  always_comb begin
    case (table_select)
      TABLE_INSTRUMENT, TABLE_REF_PRICE: row_limit = ROW_LIMIT_WIDTH'(INSTRUMENTS);
      TABLE_ACCOUNT, TABLE_ACCOUNT_STATE: row_limit = ROW_LIMIT_WIDTH'(ACCOUNTS);
      TABLE_OPEN_ORDER: row_limit = ROW_LIMIT_WIDTH'(OPEN_SETS);
      TABLE_POSITION: row_limit = ROW_LIMIT_WIDTH'(POSITION_SETS);
      default: row_limit = '0;
    endcase
  end

  assign row_in_range  = ROW_LIMIT_WIDTH'(table_row_q[TABLE_ROW_WAY-1:0]) < row_limit;
  assign config_table  = table_select inside {TABLE_INSTRUMENT, TABLE_ACCOUNT, TABLE_REF_PRICE};
  assign staged_table  = table_select inside {TABLE_INSTRUMENT, TABLE_ACCOUNT};
  assign command_known = command inside {COMMAND_READ, COMMAND_WRITE, COMMAND_STAGE};

  // A direct write races the drainer and live traffic, so it is only taken on an idle gate.
  always_comb begin
    command_refused = !init_done || !command_known || !row_in_range;
    if (command == COMMAND_STAGE && !staged_table) command_refused = 1'b1;
    if (command == COMMAND_WRITE && (regs_all_enable_q || (config_table && draining))) begin
      command_refused = 1'b1;
    end
  end

  // COMMAND ENGINE
  logic [                   2:0] engine_q;
  logic                          table_error_q;
  logic                          request_valid_q;
  logic [WINDOW_COUNT_WIDTH-1:0] window_count_q;
  logic                          commit_refused;
  logic                          commit_fire;
  logic                          table_done;
  logic                          table_failed;
  logic                          loop_read_valid;
  logic                          access_start;
  logic                          access_taken;
  logic                          access_expired;
  logic                          loop_last_window;
  logic                          access_write_q;  // command of the waiting access, for ingress

  assign commit_refused = !init_done || draining;

  // A commit written in a phase-3 cycle is applied in that cycle.
  assign commit_fire = window_end &&
      (engine_q == ENGINE_COMMIT || (write_commit && !commit_refused));

  assign table_done = table_select == TABLE_REF_PRICE ?
      price_regs_response.done : tables_regs_reply_q.done;
  assign table_failed = table_select != TABLE_REF_PRICE && tables_regs_reply_q.error;
  assign loop_read_valid = table_select == TABLE_OPEN_ORDER ?
      otable_regs_read_valid_a1 : expo_regs_read_valid_a1;

  assign access_start = write_command && !command_refused && !config_table;

  // Ingress fills the report slot with the access on the same terms, from its own slot flop and
  // the gate's report valid, so no grant crosses between the two units.
  assign access_taken = regs_ingress_access_valid
      && report_slot_available(ingress_all_slot_idle_q, regs_ingress_open_q, s_report_tvalid);

  // A waiting access is offered at the end of each window, and the wait ends with the last offer
  // refused. An access taken in that cycle goes ahead.
  assign access_expired = regs_ingress_access_valid && window_end && !access_taken &&
      window_count_q == LAST_OFFER;
  assign loop_last_window = window_end && window_count_q == LAST_LOOP_WINDOW;

  always_comb begin
    write_done  = 1'b0;
    write_error = 1'b0;
    case (engine_q)
      ENGINE_IDLE: begin
        if (write_commit) begin
          write_done  = commit_refused || commit_fire;
          write_error = commit_refused;
        end else if (write_command) begin
          write_done  = command_refused;
          write_error = command_refused;
        end else begin
          write_done = write_valid;
        end
      end
      ENGINE_TABLE: begin
        write_done  = table_done;
        write_error = table_failed;
      end
      ENGINE_ACCESS: begin
        write_done  = access_expired;
        write_error = access_expired;
      end
      ENGINE_LOOP: begin
        if (command == COMMAND_READ) begin
          write_done  = loop_read_valid || loop_last_window;
          write_error = !loop_read_valid;
        end else begin
          write_done = loop_last_window;
        end
      end
      ENGINE_COMMIT: write_done = commit_fire;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENGINE_IDLE;
      table_error_q <= 1'b0;
      request_valid_q <= 1'b0;
      regs_ingress_access_valid <= 1'b0;
      window_count_q <= '0;
      access_write_q <= 1'b0;
    end else begin
      request_valid_q <= 1'b0;
      case (engine_q)
        ENGINE_IDLE: begin
          if (write_commit && !commit_refused && !commit_fire) engine_q <= ENGINE_COMMIT;

          if (write_command) begin
            table_error_q <= command_refused;
            if (!command_refused && config_table) begin
              engine_q <= ENGINE_TABLE;
              request_valid_q <= 1'b1;
            end else if (access_start) begin
              engine_q <= ENGINE_ACCESS;
              window_count_q <= '0;
              access_write_q <= command == COMMAND_WRITE;
              // The write was accepted in the previous cycle, and a window that began by then is
              // not offered. The wait starts now in phase 0 or 3, else at the next phase 0.
              regs_ingress_access_valid <= phase_one_hot_q[PHASE_ORDER_READ] || window_end;
            end
          end
        end
        ENGINE_TABLE: begin
          if (table_done) begin
            engine_q <= ENGINE_IDLE;
            table_error_q <= table_failed;
          end
        end
        ENGINE_ACCESS: begin
          if (!regs_ingress_access_valid) begin
            if (window_end) regs_ingress_access_valid <= 1'b1;
          end else if (access_taken) begin
            engine_q <= ENGINE_LOOP;
            regs_ingress_access_valid <= 1'b0;
            window_count_q <= '0;
          end else if (access_expired) begin
            engine_q <= ENGINE_IDLE;
            regs_ingress_access_valid <= 1'b0;
            table_error_q <= 1'b1;
          end else if (window_end) begin
            window_count_q <= window_count_q + 1'b1;
          end
        end
        ENGINE_LOOP: begin
          if (window_end) window_count_q <= window_count_q + 1'b1;
          if (write_done) begin
            engine_q <= ENGINE_IDLE;
            table_error_q <= write_error;
          end
        end
        ENGINE_COMMIT: begin
          if (commit_fire) engine_q <= ENGINE_IDLE;
        end
        default: engine_q <= ENGINE_IDLE;
      endcase
    end
  end

  // TABLE DATA WINDOW
  // A config row is taken from a flop at the port and lands in the window in the cycle after done.
  // A register read in that cycle takes the landing row, so the delay is not seen.
  logic [TABLE_DATA_WORDS-1:0][WORD_WIDTH-1:0] data_q;
  logic [TABLE_DATA_WORDS-1:0][WORD_WIDTH-1:0] window;
  logic [TABLE_DATA_WORDS-1:0][WORD_WIDTH-1:0] loop_row;
  logic [TABLE_DATA_WORDS-1:0][WORD_WIDTH-1:0] config_row;
  logic [   REF_ROW_WIDTH-1:0]                 price_row_q;
  logic [TABLE_DATA_WORDS-1:0]                 data_word_write;
  logic                                        loop_row_load;
  logic                                        config_row_landing_q;

  // Loaded in every cycle, so that no logic stands between the port and the flop.
  always_ff @(posedge clk) begin
    price_row_q <= price_regs_response.row;
  end

  assign loop_row = table_select == TABLE_OPEN_ORDER ? WINDOW_WIDTH'(otable_regs_read_row_a1) :
      WINDOW_WIDTH'(expo_regs_read_row_a1);
  assign config_row = table_select == TABLE_REF_PRICE ? WINDOW_WIDTH'(price_row_q) :
      WINDOW_WIDTH'(tables_regs_reply_q.row);

  assign loop_row_load = engine_q == ENGINE_LOOP && command == COMMAND_READ && loop_read_valid;
  assign data_word_write = TABLE_DATA_WORDS'(write_valid && write_data_hit) << write_data_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_row_landing_q <= 1'b0;
    end else begin
      config_row_landing_q <= engine_q == ENGINE_TABLE && command == COMMAND_READ && table_done &&
          !table_failed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else begin
      for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
        if (loop_row_load) data_q[word] <= loop_row[word];
        else if (config_row_landing_q) data_q[word] <= config_row[word];
        else if (data_word_write[word]) data_q[word] <= write_data;
      end
    end
  end

  assign window = config_row_landing_q ? config_row : data_q;

  assign regs_state_write_row_q = data_q;

  assign regs_ingress_access = '{
          write: access_write_q,
          table_id: table_select,
          way: table_row_q[TABLE_ROW_WAY+:WAY_WIDTH],
          row: table_row_q[TABLE_ROW_WAY-1:0]
      };

  assign regs_tables_request = '{
          data: data_q,
          row: table_row_q[TABLE_ROW_WAY-1:0],
          table_id: table_select,
          command: command,
          commit: commit_fire,
          valid: request_valid_q
      };

  // SHADOW COMMIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_all_epoch_q   <= '0;
      regs_all_session_q <= '0;
      regs_all_global_q  <= '0;
    end else if (commit_fire) begin
      regs_all_epoch_q   <= regs_all_epoch_q + 1'b1;
      regs_all_session_q <= session_shadow_q;
      regs_all_global_q  <= global_shadow_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_fire_q <= 1'b0;
    else commit_fire_q <= commit_fire;
  end

  // The open staging bank flips at every commit, as the epoch counts, so it is the epoch's low bit.
  assign regs_tables_open_bank_q = regs_all_epoch_q[0];

  // KILL WRITES
  // The kill write is decoded a cycle early from the write that the front end will hold, so the
  // ports leave from flops with the values and cycles of a decode of the held write.
  logic                            account_index_valid;
  logic  [     REG_ADDR_WIDTH-1:0] next_write_word;
  logic  [ACCOUNT_FIELD_WIDTH-1:0] next_account_index;
  logic                            next_kill_global;
  logic                            next_kill_session;
  logic                            next_kill_account;
  logic                            kill_write_valid_d;
  kill_e                           kill_write_level_d;
  logic  [ACCOUNT_FIELD_WIDTH-1:0] kill_write_index_d;
  logic                            kill_write_value_d;
  logic  [           SESSIONS-1:0] kill_write_mask_d;

  assign account_index_valid = kill_account_index_q < ACCOUNT_LIMIT;

  assign next_write_word = {write_address_next[REG_ADDR_WIDTH-1:2], 2'b00};
  assign next_account_index = write_kill_index ? write_data[ACCOUNT_FIELD_WIDTH-1:0] :
      kill_account_index_q;
  assign next_kill_global = write_valid_next && next_write_word == REG_KILL_GLOBAL;
  assign next_kill_session = write_valid_next && next_write_word == REG_KILL_SESSION;
  assign next_kill_account = write_valid_next && next_write_word == REG_KILL_ACCOUNT;

  always_comb begin
    kill_write_valid_d = 1'b0;
    kill_write_level_d = KILL_NONE;
    kill_write_index_d = '0;
    kill_write_value_d = 1'b0;
    kill_write_mask_d  = '0;
    if (next_kill_global) begin
      kill_write_valid_d = 1'b1;
      kill_write_level_d = KILL_GLOBAL;
      kill_write_value_d = write_data_next[0];
    end else if (next_kill_account && next_account_index < ACCOUNT_LIMIT) begin
      kill_write_valid_d = 1'b1;
      kill_write_level_d = KILL_ACCOUNT;
      kill_write_index_d = next_account_index;
      kill_write_value_d = write_data_next[0];
    end else if (next_kill_session) begin
      kill_write_valid_d = 1'b1;
      kill_write_level_d = KILL_SESSION;
      kill_write_mask_d  = write_data_next[SESSIONS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_kill_write_valid <= 1'b0;
      regs_kill_write_level <= KILL_NONE;
      regs_kill_write_index <= '0;
      regs_kill_write_value <= 1'b0;
      regs_kill_write_mask  <= '0;
    end else begin
      regs_kill_write_valid <= kill_write_valid_d;
      regs_kill_write_level <= kill_write_level_d;
      regs_kill_write_index <= kill_write_index_d;
      regs_kill_write_value <= kill_write_value_d;
      regs_kill_write_mask  <= kill_write_mask_d;
    end
  end

  // READ DECODE
  logic [REG_ADDR_WIDTH-1:0] read_word;
  logic [REG_ADDR_WIDTH-1:0] read_data_offset;
  logic [REG_ADDR_WIDTH-1:0] read_session_offset;
  logic [REG_ADDR_WIDTH-1:0] read_counter_offset;
  logic read_data_hit;
  logic read_session_hit;
  logic read_counter_hit;
  logic [DATA_WORD_WIDTH-1:0] read_data_word;
  logic [SESSION_INDEX_WIDTH-1:0] read_session;
  logic [SESSION_LSB-1:0] read_session_field;
  logic counter_wait_q;

  assign read_word = {read_address[REG_ADDR_WIDTH-1:2], 2'b00};
  assign read_data_offset = read_word - REG_TABLE_DATA;
  assign read_session_offset = read_word - REG_SESSION_CONFIG;
  assign read_counter_offset = read_word - REG_REASON_COUNT;
  assign read_data_hit = read_data_offset < DATA_SPAN;
  assign read_session_hit = read_session_offset < SESSION_SPAN;
  assign read_counter_hit = read_counter_offset <= COUNTER_LAST;
  assign read_data_word = read_data_offset[2+:DATA_WORD_WIDTH];
  assign read_session = read_session_offset[SESSION_LSB+:SESSION_INDEX_WIDTH];
  assign read_session_field = read_session_offset[SESSION_FIELD_LSB+:SESSION_LSB];

  // Counter index is the word offset from REG_REASON_COUNT: reason codes 0-63, report types 64-71,
  // unknown reports 72, overfills 73, audit drops 74, walker cancels 75, malformed reports 76.
  // It is loaded at the address handshake, from the address that the front end takes there, so
  // that it leaves from a flop.
  // verilator lint_off UNUSEDSIGNAL
  logic [REG_ADDR_WIDTH-1:0] handshake_counter_offset;  // word offset bits only
  // verilator lint_on UNUSEDSIGNAL

  assign handshake_counter_offset = {s_axil_araddr[REG_ADDR_WIDTH-1:2], 2'b00} - REG_REASON_COUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) regs_audit_counter_index <= '0;
    else if (s_axil_arvalid && s_axil_arready) begin
      regs_audit_counter_index <= handshake_counter_offset[2+:8];
    end
  end

  // The index is held from the cycle after the address handshake and the value is taken one
  // cycle later, so the counter block may answer combinationally or from a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) counter_wait_q <= 1'b0;
    else counter_wait_q <= read_valid && read_counter_hit;
  end

  assign read_done = (read_valid && !read_counter_hit) || counter_wait_q;

  // READ MUX
  logic engine_busy;

  assign engine_busy = engine_q inside {ENGINE_TABLE, ENGINE_ACCESS, ENGINE_LOOP};

  always_comb begin
    read_value = '0;
    case (read_word)
      REG_ID: read_value = GATE_ID;
      REG_CONTROL: read_value[CONTROL_ENABLE] = regs_all_enable_q;
      REG_STATUS: begin
        read_value[STATUS_INIT_DONE] = init_done;
        read_value[STATUS_DRAINING]  = draining;
        read_value[STATUS_WALKING]   = kill_regs_walking_q;
        read_value[STATUS_OPEN_BANK] = regs_tables_open_bank_q;
      end
      REG_EPOCH: read_value = WORD_WIDTH'(regs_all_epoch_q);
      REG_KILL_GLOBAL: read_value[0] = kill_all_global_q;
      REG_KILL_SESSION: read_value = WORD_WIDTH'(kill_all_session_q);
      REG_KILL_ACCOUNT_INDEX: read_value = WORD_WIDTH'(kill_account_index_q);
      REG_KILL_ACCOUNT: begin
        read_value[0] = account_index_valid &&
            kill_all_account_q[kill_account_index_q[ACCOUNT_INDEX_WIDTH-1:0]];
      end
      REG_REF_MAX_AGE_LO: read_value = global_shadow_q.ref_max_age[31:0];
      REG_REF_MAX_AGE_HI: read_value = global_shadow_q.ref_max_age[63:32];
      REG_TABLE_SELECT: read_value = WORD_WIDTH'(table_select_q);
      REG_TABLE_ROW: read_value = WORD_WIDTH'(table_row_q);
      REG_TABLE_STATUS: begin
        read_value[TABLE_STATUS_BUSY]  = engine_busy;
        read_value[TABLE_STATUS_ERROR] = table_error_q;
      end
      default: ;
    endcase

    if (read_data_hit) read_value = window[read_data_word];

    if (read_session_hit) begin
      case (read_session_field)
        SESSION_LSB'(SESSION_CONFIG_ENABLE):
        read_value = WORD_WIDTH'(session_shadow_q[read_session].enabled);
        SESSION_LSB'(SESSION_CONFIG_RATE): read_value = session_shadow_q[read_session].rate;
        SESSION_LSB'(SESSION_CONFIG_BURST):
        read_value = WORD_WIDTH'(session_shadow_q[read_session].burst);
        default: ;
      endcase
    end

    if (read_counter_hit) read_value = audit_regs_counter_value;
  end

endmodule
