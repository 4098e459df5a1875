// Post-image arithmetic of the position entry and the open notional.
module erd_exposure_update
  import erd_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  position_entry_t                              position_before,       // numbers only
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [   ACCOUNT_FIELD_WIDTH-1:0] account,
    input  logic            [INSTRUMENT_FIELD_WIDTH-1:0] instrument,
    input  logic                                         sell,
    input  logic            [        QUANTITY_WIDTH-1:0] new_quantity,          // reservations
    input  logic            [        QUANTITY_WIDTH-1:0] old_quantity,
    input  logic            [        QUANTITY_WIDTH-1:0] fill_quantity,
    output position_entry_t                              position_after,
    input  logic            [        NOTIONAL_WIDTH-1:0] open_notional_before,
    input  logic            [        NOTIONAL_WIDTH-1:0] new_notional,          // reservations
    input  logic            [        NOTIONAL_WIDTH-1:0] old_notional,
    output logic            [        NOTIONAL_WIDTH-1:0] open_notional_after
);

  localparam int POSITION_SUM_WIDTH = POSITION_WIDTH + 3;
  localparam int NOTIONAL_SUM_WIDTH = NOTIONAL_WIDTH + 3;
  localparam logic [NOTIONAL_WIDTH-1:0] NOTIONAL_MAX = '1;
  localparam logic signed [POSITION_WIDTH-1:0] POSITION_MAX = {1'b0, {(POSITION_WIDTH - 1) {1'b1}}};
  localparam logic signed [POSITION_WIDTH-1:0] POSITION_MIN = {1'b1, {(POSITION_WIDTH - 1) {1'b0}}};
  localparam logic [POSITION_WIDTH-1:0] OPEN_MAX = '1;

  // POSITION
  // Open sides move by the reservation difference on the entry side and stay within 0 to 2^48 - 1.
  // Net moves by the fill and saturates at the signed range.
  logic [QUANTITY_WIDTH-1:0] buy_new;
  logic [QUANTITY_WIDTH-1:0] buy_old;
  logic [QUANTITY_WIDTH-1:0] sell_new;
  logic [QUANTITY_WIDTH-1:0] sell_old;
  logic [POSITION_SUM_WIDTH-1:0] buy_rows[3];
  logic [POSITION_SUM_WIDTH-1:0] sell_rows[3];
  logic [POSITION_SUM_WIDTH-1:0] buy_save_sum;
  logic [POSITION_SUM_WIDTH-1:0] buy_save_carry;
  logic [POSITION_SUM_WIDTH-1:0] sell_save_sum;
  logic [POSITION_SUM_WIDTH-1:0] sell_save_carry;
  logic [POSITION_SUM_WIDTH-1:0] buy_sum;
  logic [POSITION_SUM_WIDTH-1:0] sell_sum;
  logic [POSITION_SUM_WIDTH-1:0] net_sum;
  logic [POSITION_SUM_WIDTH-1:0] net_wide;
  logic [POSITION_SUM_WIDTH-1:0] fill_wide;
  logic [POSITION_WIDTH-1:0] open_buy;
  logic [POSITION_WIDTH-1:0] open_sell;
  logic signed [POSITION_WIDTH-1:0] net;

  // verilator lint_off UNUSEDSIGNAL
  logic buy_carry;  // the sign comes from the top sum bit
  logic sell_carry;  // the sign comes from the top sum bit
  logic net_carry;  // the sign comes from the top sum bit
  // verilator lint_on UNUSEDSIGNAL

  assign buy_new = sell ? '0 : new_quantity;
  assign buy_old = sell ? '0 : old_quantity;
  assign sell_new = sell ? new_quantity : '0;
  assign sell_old = sell ? old_quantity : '0;

  assign buy_rows[0] = POSITION_SUM_WIDTH'(position_before.open_buy);
  assign buy_rows[1] = POSITION_SUM_WIDTH'(buy_new);
  assign buy_rows[2] = ~POSITION_SUM_WIDTH'(buy_old);
  assign sell_rows[0] = POSITION_SUM_WIDTH'(position_before.open_sell);
  assign sell_rows[1] = POSITION_SUM_WIDTH'(sell_new);
  assign sell_rows[2] = ~POSITION_SUM_WIDTH'(sell_old);

  erd_dadda_tree #(
      .ROWS (3),
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_buy_tree (
      .rows (buy_rows),
      .sum  (buy_save_sum),
      .carry(buy_save_carry)
  );

  erd_dadda_tree #(
      .ROWS (3),
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_sell_tree (
      .rows (sell_rows),
      .sum  (sell_save_sum),
      .carry(sell_save_carry)
  );

  erd_prefix_add #(
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_buy_sum (
      .a        (buy_save_sum),
      .b        (buy_save_carry),
      .carry_in (1'b1),
      .sum      (buy_sum),
      .carry_out(buy_carry)
  );

  erd_prefix_add #(
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_sell_sum (
      .a        (sell_save_sum),
      .b        (sell_save_carry),
      .carry_in (1'b1),
      .sum      (sell_sum),
      .carry_out(sell_carry)
  );

  // a sell fill is added as ~f + 1
  assign net_wide = POSITION_SUM_WIDTH'(position_before.net);
  assign fill_wide = sell ? ~POSITION_SUM_WIDTH'(fill_quantity)
                            : POSITION_SUM_WIDTH'(fill_quantity);

  erd_prefix_add #(
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_net_sum (
      .a        (net_wide),
      .b        (fill_wide),
      .carry_in (sell),
      .sum      (net_sum),
      .carry_out(net_carry)
  );

  function automatic logic [POSITION_WIDTH-1:0] open_clamp(
      input logic [POSITION_SUM_WIDTH-1:0] value);
    if (value[POSITION_SUM_WIDTH-1]) return '0;
    if (value[POSITION_SUM_WIDTH-2:POSITION_WIDTH] != '0) return OPEN_MAX;
    return value[POSITION_WIDTH-1:0];
  endfunction

  function automatic logic [POSITION_WIDTH-1:0] signed_clamp(
      input logic [POSITION_SUM_WIDTH-1:0] value);
    logic [POSITION_SUM_WIDTH-POSITION_WIDTH:0] top;
    top = value[POSITION_SUM_WIDTH-1:POSITION_WIDTH-1];
    if (top != '0 && top != '1) return value[POSITION_SUM_WIDTH-1] ? POSITION_MIN : POSITION_MAX;
    return value[POSITION_WIDTH-1:0];
  endfunction

  assign open_buy  = open_clamp(buy_sum);
  assign open_sell = open_clamp(sell_sum);
  assign net       = signed_clamp(net_sum);

  // An entry with no net and nothing open is freed.
  always_comb begin
    position_after            = '0;
    position_after.open_sell  = open_sell;
    position_after.open_buy   = open_buy;
    position_after.net        = net;
    position_after.instrument = instrument;
    position_after.account    = account;
    position_after.valid      = open_sell != '0 || open_buy != '0 || net != '0;
  end

  // OPEN NOTIONAL
  logic [NOTIONAL_SUM_WIDTH-1:0] open_rows[3];
  logic [NOTIONAL_SUM_WIDTH-1:0] open_save_sum;
  logic [NOTIONAL_SUM_WIDTH-1:0] open_save_carry;
  logic [NOTIONAL_SUM_WIDTH-1:0] open_sum;

  // verilator lint_off UNUSEDSIGNAL
  logic open_carry;  // the sign comes from the top sum bit
  // verilator lint_on UNUSEDSIGNAL

  assign open_rows[0] = NOTIONAL_SUM_WIDTH'(open_notional_before);
  assign open_rows[1] = NOTIONAL_SUM_WIDTH'(new_notional);
  assign open_rows[2] = ~NOTIONAL_SUM_WIDTH'(old_notional);

  erd_dadda_tree #(
      .ROWS (3),
      .WIDTH(NOTIONAL_SUM_WIDTH)
  ) u_open_tree (
      .rows (open_rows),
      .sum  (open_save_sum),
      .carry(open_save_carry)
  );

  erd_prefix_add #(
      .WIDTH(NOTIONAL_SUM_WIDTH)
  ) u_open_sum (
      .a        (open_save_sum),
      .b        (open_save_carry),
      .carry_in (1'b1),
      .sum      (open_sum),
      .carry_out(open_carry)
  );

  assign open_notional_after = open_sum[NOTIONAL_SUM_WIDTH-1] ? '0
      : open_sum[NOTIONAL_SUM_WIDTH-2:NOTIONAL_WIDTH] != '0 ? NOTIONAL_MAX
      : open_sum[NOTIONAL_WIDTH-1:0];

endmodule
