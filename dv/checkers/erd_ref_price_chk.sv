// Checks of the reference price store: init writes, feed slot and the feed pacing it relies on.
module erd_ref_price_chk
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PHASE_WIDTH-1:0] phase,
    input logic regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,
    input logic ingress_price_valid_q,
    input logic [PHASE_WIDTH-1:0] ingress_price_phase_q,

    input logic price_enable,
    input logic price_write,
    input logic [INSTRUMENT_INDEX_WIDTH-1:0] price_address,
    input ref_row_t price_write_data,
    input logic feed_to_arriving,
    input logic feed_to_landing,
    input logic arriving_valid_q,
    input logic landing_valid_q,
    input logic command_issue,
    input logic command_read,
    input logic read_done,
    input logic response_done
);

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock
  // INIT
  init_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_init_active_q && price_enable |-> price_write &&
      32'(price_address) == 32'(regs_all_init_row_q) && price_write_data == '0);

  // FEED
  // The feed stages assume a beat shows on the ingress register in the cycle after its handshake
  // and at most one beat per window.
  feed_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_price_valid_q |-> ingress_price_phase_q == phase - 1'b1);
  one_arriving_a :
  assert property (@(posedge clk) disable iff (!rst_n) feed_to_arriving |-> !arriving_valid_q);
  one_landing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_to_landing && phase == PHASE_ORDER_READ |-> !landing_valid_q);
  landing_arriving_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_to_landing && phase == PHASE_REPORT_WRITE |-> !arriving_valid_q);

  // REPLY
  done_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_done == ($past(command_issue && !command_read) || read_done));
  // verilator lint_on SYNCASYNCNET

endmodule
