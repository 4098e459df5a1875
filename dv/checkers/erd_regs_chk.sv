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

    input logic [PHASE_WIDTH-1:0] ingress_all_phase_q,
    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    input logic regs_ingress_open_q,
    input logic regs_ingress_access_valid,
    input access_t regs_ingress_access,
    input logic ingress_regs_access_taken,
    input logic regs_kill_write_valid,
    input kill_e regs_kill_write_level,
    input logic [SESSIONS-1:0] regs_kill_write_mask,
    // verilator lint_off UNUSEDSIGNAL  // only the control fields are checked
    input table_request_t regs_tables_request,
    input table_response_t tables_regs_response,
    input price_response_t price_regs_response,
    // verilator lint_on UNUSEDSIGNAL

    // internal
    input logic write_valid
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned INIT_COUNT_WIDTH = INIT_ROW_WIDTH + 1;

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
  assign table_done = tables_regs_response.done || price_regs_response.done;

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
      regs_tables_request.commit |-> ingress_all_phase_q == PHASE_REPORT_WRITE &&
      !regs_all_init_active_q && !tables_regs_response.draining && !table_command_open_q);
  done_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) table_done |-> table_command_open_q);

  // STATE ACCESS AND KILL
  access_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_access_valid && !ingress_regs_access_taken |=>
      regs_ingress_access_valid && $stable(
      regs_ingress_access
  ));
  kill_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_kill_write_valid |-> regs_kill_write_level != KILL_NONE);
  // Kill writes are never deferred past the register write cycle.
  kill_with_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_kill_write_valid |-> write_valid);
  session_mask_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_kill_write_valid && regs_kill_write_level == KILL_SESSION |-> !$isunknown(
      regs_kill_write_mask
  ));
  // verilator lint_on SYNCASYNCNET

endmodule
