// Position values of the round's images and the order's worst-case compares.
module erd_position_check
  import erd_pkg::*;
#(
    localparam int OUTCOMES = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    input position_entry_t order_base,  // the order's position before the round, numbers only
    input position_entry_t report_base,
    input reservation_t order_change,
    input reservation_t [OUTCOMES-1:0] report_change,
    // verilator lint_on UNUSEDSIGNAL
    input logic [QUANTITY_WIDTH-1:0] fill_quantity,
    input logic fill,

    // SHARING
    input logic order_moves,
    input logic report_first,
    input logic same_position,
    input logic same_entry,

    // One copy per sum of the order's image, of order_moves and of report_first && same_position
    input logic [ORDER_IMAGE_SUMS-1:0] order_moves_copy,
    input logic [ORDER_IMAGE_SUMS-1:0] report_into_order_copy,

    input logic [POSITION_WIDTH-1:0] long_limit,
    input logic [POSITION_WIDTH-1:0] short_limit,

    // VALUES AFTER, limited to their ranges
    output logic signed [POSITION_WIDTH-1:0]                     order_net,
    output logic        [POSITION_WIDTH-1:0]                     order_open_buy,
    output logic        [POSITION_WIDTH-1:0]                     order_open_sell,
    output logic signed [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_net,
    output logic        [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_buy,
    output logic        [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_sell,

    // ORDER CHECKS on its accept image
    output logic long_over,
    output logic short_over,
    output logic short_positive
);

  localparam int W = POSITION_WIDTH + 5;
  localparam int REJECT = 0;
  localparam int ACCEPT = 1;
  localparam int TERM_ROWS = 2;

  // RANGES
  localparam logic [POSITION_WIDTH-1:0] OPEN_MAX = '1;
  localparam logic [W-1:0] NET_MIN_WIDE = {{(W - POSITION_WIDTH) {1'b1}}, POSITION_MIN};
  localparam logic [W-1:0] NET_MAX_NEGATED = ~W'(POSITION_MAX) + W'(1);
  localparam logic [W-1:0] NET_MAX_WIDE = W'(POSITION_MAX);
  localparam logic [W-1:0] NET_MIN_NEGATED = W'(1) << (POSITION_WIDTH - 1);

  // TERMS
  // A quantity change is after + ~before with one in the constant, on the entry's side only. The
  // term functions read only a few fields of a reservation.
  // verilator lint_off UNUSEDSIGNAL
  typedef struct packed {
    logic [W-1:0] constant;
    logic [TERM_ROWS-1:0][W-1:0] rows;
  } term_t;

  function automatic term_t quantity_term(input reservation_t change,
                                          input logic [QUANTITY_WIDTH-1:0] prior,
                                          input logic included, input logic sell);
    term_t result;
    result = '0;
    if (included && change.applies && change.sell == sell) begin
      result.rows[0]  = W'(change.quantity_after);
      result.rows[1]  = ~W'(prior);
      result.constant = W'(1);
    end
    return result;
  endfunction

  // +f for a buy, ~f + 1 for a sell
  function automatic term_t fill_term(input reservation_t change, input logic included,
                                      input logic negate);
    term_t result;
    logic  sell;
    result = '0;
    sell   = change.sell ^ negate;
    if (included && change.applies && fill) begin
      result.rows[0]  = sell ? ~W'(fill_quantity) : W'(fill_quantity);
      result.constant = W'(sell);
    end
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [W-1:0] signed_widen(input logic [POSITION_WIDTH-1:0] value);
    return W'(signed'(value));
  endfunction

  function automatic term_t with_constant(input term_t term, input logic [W-1:0] constant);
    term_t result;
    result = term;
    result.constant = term.constant + constant;
    return result;
  endfunction

  // The top bits of a wide sum say whether it left the range, so each limit is a late select.
  function automatic logic net_high(input logic [W-1:0] value);
    return !value[W-1] && value[W-2:POSITION_WIDTH-1] != '0;
  endfunction

  function automatic logic net_low(input logic [W-1:0] value);
    return value[W-1] && value[W-2:POSITION_WIDTH-1] != '1;
  endfunction

  function automatic logic [POSITION_WIDTH-1:0] net_limited(input logic [W-1:0] value);
    if (net_high(value)) return POSITION_MAX;
    if (net_low(value)) return POSITION_MIN;
    return value[POSITION_WIDTH-1:0];
  endfunction

  function automatic logic open_high(input logic [W-1:0] value);
    return !value[W-1] && value[W-2:POSITION_WIDTH] != '0;
  endfunction

  function automatic logic [POSITION_WIDTH-1:0] open_limited(input logic [W-1:0] value);
    if (value[W-1]) return '0;
    if (open_high(value)) return OPEN_MAX;
    return value[POSITION_WIDTH-1:0];
  endfunction

  // SHARED CHANGES
  logic report_into_order;
  logic order_into_report;
  logic [QUANTITY_WIDTH-1:0] order_before;
  logic [QUANTITY_WIDTH-1:0] own_before;

  assign report_into_order = report_first && same_position;
  assign order_into_report = !report_first && same_position && order_moves;
  assign order_before = same_entry ? report_change[REJECT].quantity_before
                                   : order_change.quantity_before;
  assign own_before = same_entry ? report_change[REJECT].quantity_after
                                 : order_change.quantity_before;

  // One sum per value: base, two terms and the constant.
  localparam int VALUE_ROWS = 2 * TERM_ROWS + 2;

  function automatic logic [VALUE_ROWS*W-1:0] value_rows(input logic [W-1:0] base,
                                                         input term_t first, input term_t second);
    logic [VALUE_ROWS-1:0][W-1:0] rows;
    rows[0] = base;
    rows[1] = first.rows[0];
    rows[2] = first.rows[1];
    rows[3] = second.rows[0];
    rows[4] = second.rows[1];
    rows[5] = first.constant + second.constant;
    return rows;
  endfunction

  // ORDER IMAGE
  // The flags that include a term also form its sign bits and constant, which every sum repeats in
  // about twenty columns of its tree. Each sum of the order's image therefore builds its terms
  // from its own copy of the flags, because one shared flag loaded hundreds of tree inputs.
  typedef struct packed {
    term_t net;
    term_t net_negated;
    term_t buy_report;
    term_t buy_order;
    term_t sell_report;
    term_t sell_order;
    term_t own;
  } order_terms_t;

  function automatic order_terms_t order_terms(input logic moves, input logic report_into);
    order_terms_t terms;
    logic report_quantity_into;
    report_quantity_into = report_into && !same_entry;
    terms.net = fill_term(report_change[REJECT], report_into, 1'b0);
    terms.net_negated = fill_term(report_change[REJECT], report_into, 1'b1);
    terms.buy_report = quantity_term(report_change[REJECT], report_change[REJECT].quantity_before,
                                     report_quantity_into, 1'b0);
    terms.buy_order = quantity_term(order_change, order_before, moves, 1'b0);
    terms.sell_report = quantity_term(report_change[REJECT], report_change[REJECT].quantity_before,
                                      report_quantity_into, 1'b1);
    terms.sell_order = quantity_term(order_change, order_before, moves, 1'b1);

    // A report first on the position can take open buy or open sell below 0 when a row written
    // through the table window no longer matches the open orders. The order then starts from 0,
    // so its own change is also summed alone, from the entry the report left.
    terms.own = quantity_term(order_change, own_before, moves, order_change.sell);
    return terms;
  endfunction

  order_terms_t [ORDER_IMAGE_SUMS-1:0] order_image_terms;

  always_comb begin
    for (int copy = 0; copy < ORDER_IMAGE_SUMS; copy++) begin
      order_image_terms[copy] = order_terms(order_moves_copy[copy], report_into_order_copy[copy]);
    end
  end

  // Rows of one value of the order's image, which read only the terms of that value.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VALUE_ROWS*W-1:0] net_rows(input order_terms_t terms);
    return value_rows(signed_widen(order_base.net), terms.net, '0);
  endfunction

  function automatic logic [VALUE_ROWS*W-1:0] minus_net_rows(input order_terms_t terms);
    return
        value_rows(~signed_widen(order_base.net), terms.net_negated, '{constant: W'(1), rows: '0});
  endfunction

  function automatic logic [VALUE_ROWS*W-1:0] buy_rows(input order_terms_t terms);
    return value_rows(W'(order_base.open_buy), terms.buy_report, terms.buy_order);
  endfunction

  function automatic logic [VALUE_ROWS*W-1:0] sell_rows(input order_terms_t terms);
    return value_rows(W'(order_base.open_sell), terms.sell_report, terms.sell_order);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // RANGE OF THE START
  // A fill or a quantity change is below 2^32, so only the low 32 bits of the start need a carry.
  // These flags are ready well before the wide sums, and they select among the compares.
  localparam int LOW = QUANTITY_WIDTH;

  logic report_moves_order;
  logic [LOW:0] net_low_sum;
  logic [LOW+1:0] buy_low_sum;
  logic [LOW+1:0] sell_low_sum;
  logic net_above;
  logic net_below;
  logic buy_floor;
  logic sell_floor;

  assign report_moves_order = report_into_order && report_change[REJECT].applies;
  assign net_low_sum = {1'b0, order_base.net[LOW-1:0]} + {1'b0, fill_quantity};
  assign buy_low_sum = {2'b0, order_base.open_buy[LOW-1:0]}
      + {2'b0, report_change[REJECT].quantity_after} - {2'b0, report_change[REJECT].quantity_before};
  assign sell_low_sum = {2'b0, order_base.open_sell[LOW-1:0]}
      + {2'b0, report_change[REJECT].quantity_after} - {2'b0, report_change[REJECT].quantity_before};

  assign net_above = report_moves_order && fill && !report_change[REJECT].sell
      && order_base.net[POSITION_WIDTH-1:LOW] == {1'b0, {(POSITION_WIDTH - LOW - 1) {1'b1}}}
      && net_low_sum[LOW];
  assign net_below = report_moves_order && fill && report_change[REJECT].sell
      && order_base.net[POSITION_WIDTH-1:LOW] == {1'b1, {(POSITION_WIDTH - LOW - 1) {1'b0}}}
      && order_base.net[LOW-1:0] < fill_quantity;
  assign buy_floor = report_moves_order && !report_change[REJECT].sell
      && order_base.open_buy[POSITION_WIDTH-1:LOW] == '0 && buy_low_sum[LOW+1];
  assign sell_floor = report_moves_order && report_change[REJECT].sell
      && order_base.open_sell[POSITION_WIDTH-1:LOW] == '0 && sell_low_sum[LOW+1];

  // SUMS
  // Values of the three images, the order's start after a report and its own change, then the
  // three compares of the order and their forms for a limited start.
  localparam int VALUES = 10;
  localparam int CHECKS = 3;
  localparam int CHECK_ROWS = 2 * VALUE_ROWS + 1;
  localparam int RANGE_CHECKS = 9;
  localparam int RANGE_ROWS = VALUE_ROWS + 1;

  localparam int OWN = 9;

  // Copy of the flags for each sum of the order's image: net, open buy, open sell, the order's
  // own change, then the checks and the range checks.
  localparam int OWN_COPY = 3;
  localparam int CHECK_COPY = 4;
  localparam int RANGE_COPY = CHECK_COPY + CHECKS;

  if (RANGE_COPY + RANGE_CHECKS != ORDER_IMAGE_SUMS) begin : g_copy_count
    $error("ORDER_IMAGE_SUMS must count the sums of the order's image");
  end

  localparam int LONG_NET_HIGH = 0;
  localparam int LONG_NET_LOW = 1;
  localparam int LONG_FLOOR = 2;
  localparam int LONG_FLOOR_NET_HIGH = 3;
  localparam int SHORT_NET_HIGH = 4;
  localparam int SHORT_NET_LOW = 5;
  localparam int SHORT_FLOOR = 6;
  localparam int SHORT_FLOOR_NET_LOW = 7;
  localparam int POSITIVE_FLOOR = 8;

  logic [VALUES-1:0][VALUE_ROWS*W-1:0] value_sets;
  logic [VALUES-1:0][W-1:0] value_sums;
  logic [CHECKS-1:0][CHECK_ROWS*W-1:0] check_sets;
  logic [CHECKS-1:0][W-1:0] check_sums;
  logic [RANGE_CHECKS-1:0][RANGE_ROWS*W-1:0] range_sets;
  logic [RANGE_CHECKS-1:0][W-1:0] range_sums;

  // The long compare at net 2^47 - 1 takes that value in its limit row. Added to the order's
  // constant, it would drive some 46 columns of the tree from one net.
  logic [W-1:0] long_limit_net_high;

  assign long_limit_net_high = ~W'(long_limit) + NET_MAX_WIDE;

  always_comb begin
    order_terms_t terms;
    term_t order_with_net;  // the order's term with a limited net in its constant

    value_sets[0] = net_rows(order_image_terms[0]);
    value_sets[1] = buy_rows(order_image_terms[1]);
    value_sets[2] = sell_rows(order_image_terms[2]);
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      logic order_included;
      order_included = order_into_report && outcome == ACCEPT;
      value_sets[3+3*outcome] = value_rows(signed_widen(report_base.net),
                                           fill_term(report_change[outcome], 1'b1, 1'b0), '0);
      value_sets[4+3*outcome] = value_rows(
        W'(report_base.open_buy),
        quantity_term(
          order_change, order_change.quantity_before, order_included, 1'b0
        ),
        quantity_term(
          report_change[outcome], report_change[outcome].quantity_before, 1'b1, 1'b0)
      );
      value_sets[5+3*outcome] = value_rows(
        W'(report_base.open_sell),
        quantity_term(
          order_change, order_change.quantity_before, order_included, 1'b1
        ),
        quantity_term(
          report_change[outcome], report_change[outcome].quantity_before, 1'b1, 1'b1)
      );
    end

    value_sets[OWN] = value_rows('0, order_image_terms[OWN_COPY].own, '0);

    // net + open buy - long limit - 1 >= 0 is over the long limit, open sell - net - short
    // limit - 1 >= 0 over the short limit, and open sell - net - 1 >= 0 a short sale.
    terms = order_image_terms[CHECK_COPY];
    check_sets[0] = {~W'(long_limit), buy_rows(terms), net_rows(terms)};
    terms = order_image_terms[CHECK_COPY+1];
    check_sets[1] = {~W'(short_limit), minus_net_rows(terms), sell_rows(terms)};
    terms = order_image_terms[CHECK_COPY+2];
    check_sets[2] = {~W'(0), minus_net_rows(terms), sell_rows(terms)};

    // The compares again for a start that a report limited: net at 2^47 - 1 or -2^47, or the
    // order's own change alone where the report left its side at 0.
    terms = order_image_terms[RANGE_COPY+LONG_NET_HIGH];
    range_sets[LONG_NET_HIGH] = {long_limit_net_high, buy_rows(terms)};
    terms = order_image_terms[RANGE_COPY+LONG_NET_LOW];
    order_with_net = with_constant(terms.buy_order, NET_MIN_WIDE);
    range_sets[LONG_NET_LOW] = {
      ~W'(long_limit), value_rows(W'(order_base.open_buy), terms.buy_report, order_with_net)
    };
    terms = order_image_terms[RANGE_COPY+LONG_FLOOR];
    range_sets[LONG_FLOOR] = {
      ~W'(long_limit), value_rows(signed_widen(order_base.net), terms.net, terms.own)
    };
    terms = order_image_terms[RANGE_COPY+LONG_FLOOR_NET_HIGH];
    range_sets[LONG_FLOOR_NET_HIGH] = {~W'(long_limit), value_rows(NET_MAX_WIDE, terms.own, '0)};
    terms = order_image_terms[RANGE_COPY+SHORT_NET_HIGH];
    order_with_net = with_constant(terms.sell_order, NET_MAX_NEGATED);
    range_sets[SHORT_NET_HIGH] = {
      ~W'(short_limit), value_rows(W'(order_base.open_sell), terms.sell_report, order_with_net)
    };
    terms = order_image_terms[RANGE_COPY+SHORT_NET_LOW];
    order_with_net = with_constant(terms.sell_order, NET_MIN_NEGATED);
    range_sets[SHORT_NET_LOW] = {
      ~W'(short_limit), value_rows(W'(order_base.open_sell), terms.sell_report, order_with_net)
    };
    terms = order_image_terms[RANGE_COPY+SHORT_FLOOR];
    range_sets[SHORT_FLOOR] = {
      ~W'(short_limit),
      value_rows(~signed_widen(order_base.net), terms.net_negated, with_constant(terms.own, W'(1)))
    };
    terms = order_image_terms[RANGE_COPY+SHORT_FLOOR_NET_LOW];
    range_sets[SHORT_FLOOR_NET_LOW] = {
      ~W'(short_limit), value_rows(NET_MIN_NEGATED, terms.own, '0)
    };
    terms = order_image_terms[RANGE_COPY+POSITIVE_FLOOR];
    range_sets[POSITIVE_FLOOR] = {
      W'(0), value_rows(~signed_widen(order_base.net), terms.net_negated, terms.own)
    };
  end

  for (genvar value = 0; value < VALUES; value++) begin : g_value
    logic [W-1:0] rows[VALUE_ROWS];

    always_comb begin
      for (int row = 0; row < VALUE_ROWS; row++) rows[row] = value_sets[value][row*W+:W];
    end

    erd_row_sum #(
        .ROWS (VALUE_ROWS),
        .WIDTH(W)
    ) u_sum (
        .rows(rows),
        .sum (value_sums[value])
    );
  end

  for (genvar check = 0; check < CHECKS; check++) begin : g_check
    logic [W-1:0] rows[CHECK_ROWS];

    always_comb begin
      for (int row = 0; row < CHECK_ROWS; row++) rows[row] = check_sets[check][row*W+:W];
    end

    erd_row_sum #(
        .ROWS (CHECK_ROWS),
        .WIDTH(W)
    ) u_sum (
        .rows(rows),
        .sum (check_sums[check])
    );
  end

  for (genvar check = 0; check < RANGE_CHECKS; check++) begin : g_range
    logic [W-1:0] rows[RANGE_ROWS];

    always_comb begin
      for (int row = 0; row < RANGE_ROWS; row++) rows[row] = range_sets[check][row*W+:W];
    end

    erd_row_sum #(
        .ROWS (RANGE_ROWS),
        .WIDTH(W)
    ) u_sum (
        .rows(rows),
        .sum (range_sums[check])
    );
  end

  // RANGE OF THE ORDER'S VALUES
  logic buy_above;
  logic sell_above;
  logic sell_half;  // open sell with the order at 2^47 or more
  logic [POSITION_WIDTH-1:0] own_open;

  assign buy_above = open_high(value_sums[1]);
  assign sell_above = open_high(value_sums[2]);
  assign sell_half = net_high(value_sums[2]);

  // IMAGES
  assign own_open = open_limited(value_sums[OWN]);
  assign order_net = net_above ? POSITION_MAX
      : net_below ? POSITION_MIN : value_sums[0][POSITION_WIDTH-1:0];
  assign order_open_buy = buy_floor && !order_change.sell ? own_open : open_limited(value_sums[1]);
  assign order_open_sell = sell_floor && order_change.sell ? own_open : open_limited(value_sums[2]);

  always_comb begin
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      report_net[outcome] = net_limited(value_sums[3+3*outcome]);
      report_open_buy[outcome] = open_limited(value_sums[4+3*outcome]);
      report_open_sell[outcome] = open_limited(value_sums[5+3*outcome]);
    end
  end

  // COMPARES
  // An open side past 2^48 - 1 fails its compare. The cases without a sum of their own are decided
  // by the bound alone.
  logic [RANGE_CHECKS-1:0] range_over;

  always_comb begin
    for (int check = 0; check < RANGE_CHECKS; check++) range_over[check] = !range_sums[check][W-1];
  end

  // The main compares come last, behind one gate.
  logic long_main;
  logic short_main;

  assign long_main = !buy_floor && !buy_above && !net_above && !net_below;
  assign short_main = !sell_floor && !sell_above && !net_above && !net_below;

  assign long_over = (long_main && !check_sums[0][W-1])
      || (buy_floor && net_above && range_over[LONG_FLOOR_NET_HIGH])
      || (buy_floor && !net_above && !net_below && range_over[LONG_FLOOR])
      || (!buy_floor && buy_above)
      || (!buy_floor && net_above && range_over[LONG_NET_HIGH])
      || (!buy_floor && net_below && range_over[LONG_NET_LOW]);
  assign short_over = (short_main && !check_sums[1][W-1])
      || (sell_floor && net_below && range_over[SHORT_FLOOR_NET_LOW])
      || (sell_floor && !net_above && !net_below && range_over[SHORT_FLOOR])
      || (!sell_floor && sell_above)
      || (!sell_floor && net_above && range_over[SHORT_NET_HIGH])
      || (!sell_floor && net_below && range_over[SHORT_NET_LOW]);
  assign short_positive = (!sell_floor && !net_above && !net_below && !check_sums[2][W-1])
      || (sell_floor && !net_above && !net_below && range_over[POSITIVE_FLOOR])
      || net_below
      || (!sell_floor && net_above && sell_half);

endmodule
