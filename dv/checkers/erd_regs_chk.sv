// Checks of the register block: AXI4-Lite handshakes, init sequencer, commit and table requests.
module erd_regs_chk
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,

    input logic [PHASE_WIDTH-1:0] phase_q,
    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    input logic regs_ingress_open_q,
    input logic regs_ingress_access_valid,
    input access_t regs_ingress_access,
    input logic access_taken,
    input logic regs_kill_write_valid,
    input kill_e regs_kill_write_level,
    input logic [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index,
    input logic regs_kill_write_value,
    input logic [SESSIONS-1:0] regs_kill_write_mask,
    // verilator lint_off UNUSEDSIGNAL  // only the control fields are checked
    input table_request_t regs_tables_request,
    input table_reply_t tables_regs_reply_q,
    input price_response_t price_regs_response,
    // verilator lint_on UNUSEDSIGNAL
    input logic regs_tables_open_bank_q,

    // internal
    input logic write_valid,
    // verilator lint_off UNUSEDSIGNAL  // byte offset and data bits beyond a kill write unused
    input logic [REG_ADDR_WIDTH-1:0] write_address,
    input logic [31:0] write_data,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ACCOUNT_FIELD_WIDTH-1:0] kill_account_index_q,
    input logic access_start,
    input logic access_expired,
    input logic draining,
    input logic config_row_landing_q
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned INIT_COUNT_WIDTH = INIT_ROW_WIDTH + 1;

  // Worst case from the write_valid cycle of a state access to its response: the first window
  // begins within three cycles, the wait spans ACCESS_WAIT_WINDOWS windows, and a taken access
  // completes five window ends after the one that took it, with the response a cycle later.
  localparam int unsigned LOOP_WINDOWS = 5;
  localparam int unsigned ACCESS_RESPONSE_CYCLES =
      (PHASES - 1) + ACCESS_WAIT_WINDOWS * PHASES - 1 + LOOP_WINDOWS * PHASES + 1;
  localparam int unsigned OFFER_COUNT_WIDTH = $clog2(ACCESS_WAIT_WINDOWS + 1);
  localparam int unsigned AGE_WIDTH = $clog2(ACCESS_RESPONSE_CYCLES + 2);

  // OPEN TRANSFERS
  logic [1:0] addresses_open_q;
  logic [1:0] data_open_q;
  logic [1:0] reads_open_q;
  logic       table_command_open_q;
  logic       address_fire;
  logic       data_fire;
  logic       response_fire;
  logic       read_address_fire;
  logic       read_data_fire;
  logic       table_done;

  assign address_fire = s_axil_awvalid && s_axil_awready;
  assign data_fire = s_axil_wvalid && s_axil_wready;
  assign response_fire = s_axil_bvalid && s_axil_bready;
  assign read_address_fire = s_axil_arvalid && s_axil_arready;
  assign read_data_fire = s_axil_rvalid && s_axil_rready;
  assign table_done = tables_regs_reply_q.done || price_regs_response.done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_open_q <= '0;
      data_open_q <= '0;
      reads_open_q <= '0;
      table_command_open_q <= 1'b0;
    end else begin
      addresses_open_q <= addresses_open_q + 2'(address_fire) - 2'(response_fire);
      data_open_q <= data_open_q + 2'(data_fire) - 2'(response_fire);
      reads_open_q <= reads_open_q + 2'(read_address_fire) - 2'(read_data_fire);
      if (regs_tables_request.valid) table_command_open_q <= 1'b1;
      else if (table_done) table_command_open_q <= 1'b0;
    end
  end

  // CYCLES SINCE RESET
  logic [INIT_COUNT_WIDTH-1:0] cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_q <= '0;
    else if (cycles_q <= INIT_COUNT_WIDTH'(INIT_ROWS)) cycles_q <= cycles_q + 1'b1;
  end

  // No port takes a transfer while the block is in reset.
  // Checked from the second sampled cycle of a reset, because flops that start in their reset
  // state see no reset edge in simulation and only clear at the first clock.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) reset_seen_q <= !rst_n;
  closed_in_reset_a :
  assert property (@(posedge clk) !rst_n && reset_seen_q
      |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock
  // AXI4-LITE HANDSHAKES
  handshake_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ));
  write_response_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  read_response_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  write_response_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> addresses_open_q != '0 && data_open_q != '0);
  read_response_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open_q != '0);
  one_write_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) addresses_open_q <= 2'd1 && data_open_q <= 2'd1);
  one_read_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q <= 2'd1);
  write_response_code_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {RESP_OKAY, RESP_SLVERR});
  read_response_code_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == RESP_OKAY);

  // INIT SEQUENCER
  init_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_init_active_q == (cycles_q < INIT_COUNT_WIDTH'(INIT_ROWS)));
  init_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_init_active_q |-> INIT_COUNT_WIDTH'(regs_all_init_row_q) == cycles_q);
  ports_closed_in_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_open_q == !regs_all_init_active_q);

  // TABLE REQUESTS AND COMMIT
  request_after_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_tables_request.valid |-> !regs_all_init_active_q && !table_command_open_q);
  commit_at_boundary_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_tables_request.commit |-> phase_q == PHASE_REPORT_WRITE &&
      !regs_all_init_active_q && !draining && !table_command_open_q);
  open_bank_flips_at_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tables_open_bank_q == ($past(
      regs_tables_open_bank_q
  ) ^ $past(
      regs_tables_request.commit
  )));
  done_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) table_done |-> table_command_open_q);
  // A config row lands in the data window a cycle after done, where no register write can meet it.
  row_landing_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) config_row_landing_q |-> !write_valid);

  // STATE ACCESS WAIT
  // The checker keeps its own count of the report slots offered to a state access. A window is
  // eligible once a phase-0 cycle at or after the cycle following the accepted write has passed.
  logic                         write_accepted;
  logic                         write_accepted_q;
  logic                         access_waiting_q;
  logic                         window_seen_q;
  logic                         window_eligible;
  logic                         access_offer;
  logic [OFFER_COUNT_WIDTH-1:0] offers_q;
  logic                         response_due_q;
  logic [        AGE_WIDTH-1:0] response_age_q;

  assign write_accepted = (address_fire || addresses_open_q != '0) &&
      (data_fire || data_open_q != '0) && !(addresses_open_q != '0 && data_open_q != '0);
  assign window_eligible = window_seen_q || phase_q == PHASE_ORDER_READ;
  assign access_offer = regs_ingress_access_valid && phase_q == PHASE_REPORT_WRITE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_accepted_q <= 1'b0;
      access_waiting_q <= 1'b0;
      window_seen_q <= 1'b0;
      offers_q <= '0;
      response_due_q <= 1'b0;
      response_age_q <= '0;
    end else begin
      write_accepted_q <= write_accepted;

      if (access_start) begin
        access_waiting_q <= 1'b1;
        window_seen_q <= phase_q == PHASE_ORDER_READ;
        offers_q <= '0;
      end else if (access_waiting_q) begin
        if (access_taken || access_expired) access_waiting_q <= 1'b0;
        if (phase_q == PHASE_ORDER_READ) window_seen_q <= 1'b1;
        if (access_offer) offers_q <= offers_q + 1'b1;
      end

      if (access_start) begin
        response_due_q <= 1'b1;
        response_age_q <= '0;
      end else if (response_due_q) begin
        if (s_axil_bvalid) response_due_q <= 1'b0;
        response_age_q <= response_age_q + 1'b1;
      end
    end
  end

  write_after_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == write_accepted_q);
  access_start_with_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_start |-> write_valid);
  access_valid_while_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_access_valid |-> access_waiting_q);
  access_offered_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_offer |-> window_seen_q);
  access_offered_every_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_waiting_q && window_eligible |-> regs_ingress_access_valid);
  access_offers_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_waiting_q |-> offers_q < OFFER_COUNT_WIDTH'(ACCESS_WAIT_WINDOWS));
  access_taken_on_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_taken |-> access_offer);
  access_expires_on_last_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_expired |-> access_offer &&
      offers_q == OFFER_COUNT_WIDTH'(ACCESS_WAIT_WINDOWS - 1));
  access_last_offer_ends_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_offer && offers_q == OFFER_COUNT_WIDTH'(ACCESS_WAIT_WINDOWS - 1) |->
      access_taken || access_expired);
  access_taken_or_expired_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(access_taken && access_expired));
  access_expiry_error_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_expired |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR);
  access_response_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_due_q |-> response_age_q < AGE_WIDTH'(ACCESS_RESPONSE_CYCLES));

  // STATE WRITE RESPONSE
  // A WRITE taken at the end of window k answers in the cycle after the last cycle of window k + 5,
  // after its row has been pushed and written, so no enabled order can meet it.
  localparam logic [AGE_WIDTH-1:0] WRITE_RESPONSE_AGE = AGE_WIDTH'(LOOP_WINDOWS * PHASES);

  logic                 write_travels_q;
  logic [AGE_WIDTH-1:0] write_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_travels_q <= 1'b0;
      write_age_q     <= '0;
    end else if (access_taken) begin
      write_travels_q <= regs_ingress_access.write;
      write_age_q     <= '0;
    end else if (write_travels_q) begin
      if (s_axil_bvalid) write_travels_q <= 1'b0;
      write_age_q <= write_age_q + 1'b1;
    end
  end

  access_write_response_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_travels_q |-> s_axil_bvalid == (write_age_q == WRITE_RESPONSE_AGE));

  // STATE ACCESS AND KILL
  access_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_access_valid && !access_taken && !access_expired |=>
      regs_ingress_access_valid && $stable(
      regs_ingress_access
  ));
  kill_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_kill_write_valid |-> regs_kill_write_level != KILL_NONE);
  // Kill writes are never deferred past the register write cycle.
  kill_with_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_kill_write_valid |-> write_valid);
  // The kill ports are registered from the next write of the front end, so they must equal a
  // decode of the write that it holds in the same cycle.
  logic  [     REG_ADDR_WIDTH-1:0] held_word;
  logic                            held_kill_valid;
  kill_e                           held_kill_level;
  logic  [ACCOUNT_FIELD_WIDTH-1:0] held_kill_index;
  logic                            held_kill_value;
  logic  [           SESSIONS-1:0] held_kill_mask;

  assign held_word = {write_address[REG_ADDR_WIDTH-1:2], 2'b00};

  always_comb begin
    held_kill_valid = 1'b0;
    held_kill_level = KILL_NONE;
    held_kill_index = '0;
    held_kill_value = 1'b0;
    held_kill_mask  = '0;
    if (write_valid && held_word == REG_KILL_GLOBAL) begin
      held_kill_valid = 1'b1;
      held_kill_level = KILL_GLOBAL;
      held_kill_value = write_data[0];
    end else if (write_valid && held_word == REG_KILL_ACCOUNT
        && kill_account_index_q < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)) begin
      held_kill_valid = 1'b1;
      held_kill_level = KILL_ACCOUNT;
      held_kill_index = kill_account_index_q;
      held_kill_value = write_data[0];
    end else if (write_valid && held_word == REG_KILL_SESSION) begin
      held_kill_valid = 1'b1;
      held_kill_level = KILL_SESSION;
      held_kill_mask  = write_data[SESSIONS-1:0];
    end
  end

  kill_write_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_kill_write_valid == held_kill_valid && regs_kill_write_level == held_kill_level
      && regs_kill_write_index == held_kill_index && regs_kill_write_value == held_kill_value
      && regs_kill_write_mask == held_kill_mask);
  session_mask_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_kill_write_valid && regs_kill_write_level == KILL_SESSION |-> !$isunknown(
      regs_kill_write_mask
  ));
  // verilator lint_on SYNCASYNCNET

endmodule
