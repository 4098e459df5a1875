// REPORTS OF THE MATRIX
// Each one answers an order K bought or sold 10 at 100, brought first to the state the report
// answers.
localparam int SAME_ROUND_ACK_NEW = 0;
localparam int SAME_ROUND_ACK_REPLACE = 1;
localparam int SAME_ROUND_ACK_CANCEL = 2;
localparam int SAME_ROUND_PARTIAL_FILL = 3;
localparam int SAME_ROUND_PARTIAL_FILL_REPLACE = 4;
localparam int SAME_ROUND_FULL_FILL = 5;
localparam int SAME_ROUND_FULL_FILL_REPLACE = 6;
localparam int SAME_ROUND_CANCEL_ACK = 7;
localparam int SAME_ROUND_REJECT_NEW = 8;
localparam int SAME_ROUND_REJECT_REPLACE = 9;
localparam int SAME_ROUND_REJECT_CANCEL = 10;
localparam int SAME_ROUND_UNSOLICITED = 11;
localparam int SAME_ROUND_REPORTS = 12;

localparam string SAME_ROUND_NAMES[SAME_ROUND_REPORTS] = '{
    "same_round_ack_new",
    "same_round_ack_replace",
    "same_round_ack_cancel",
    "same_round_partial_fill",
    "same_round_partial_fill_replace",
    "same_round_full_fill",
    "same_round_full_fill_replace",
    "same_round_cancel_ack",
    "same_round_reject_new",
    "same_round_reject_replace",
    "same_round_reject_cancel",
    "same_round_unsolicited"
};

// Orders of the matrix: a new order with another id on the same position, a new order with the
// id of K, and a replace and a cancel of K.
localparam int SAME_ROUND_NEW = 0;
localparam int SAME_ROUND_DUPLICATE = 1;
localparam int SAME_ROUND_REPLACE = 2;
localparam int SAME_ROUND_CANCEL = 3;
localparam int SAME_ROUND_ORDERS = 4;

typedef struct {
  logic [POSITION_WIDTH-1:0] position_limit;
  logic [NOTIONAL_WIDTH-1:0] credit_limit;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [31:0] quantity;
  logic [7:0] report_first;  // reason when the report applies first, 0 to accept
  logic [7:0] order_first;
} same_round_case_t;

function automatic same_round_case_t same_round_case(int report, int order);
  same_round_case_t c;
  c.position_limit = ROUND_NO_POSITION_LIMIT;
  c.credit_limit = ROUND_NO_CREDIT_LIMIT;
  c.price = ROUND_PRICE;
  c.quantity = 32'd10;
  c.report_first = REASON_NONE;
  c.order_first = REASON_NONE;

  // Limits put the order's verdict on the edge that the report moves, where it moves one.
  case (report)
    SAME_ROUND_ACK_NEW, SAME_ROUND_ACK_CANCEL, SAME_ROUND_REJECT_CANCEL:
    case (order)
      SAME_ROUND_NEW: begin
        c.position_limit = 48'd15;
        c.quantity = 32'd5;
      end
      SAME_ROUND_REPLACE: begin
        c.position_limit = 48'd15;
        c.quantity = 32'd15;
      end
      default: ;
    endcase
    SAME_ROUND_ACK_REPLACE:
    case (order)
      SAME_ROUND_NEW: begin
        c.position_limit = 48'd10;
        c.quantity = 32'd6;
        c.order_first = ROUND_POSITION_REASON;
      end
      SAME_ROUND_REPLACE: begin
        c.position_limit = 48'd10;
        c.order_first = REASON_REPLACE_PENDING;
      end
      default: ;
    endcase
    SAME_ROUND_PARTIAL_FILL:
    case (order)
      SAME_ROUND_NEW: begin
        c.credit_limit = 96'd1000;
        c.price = 40'sd40;
        c.quantity = 32'd1;
        c.order_first = REASON_CREDIT_LIMIT;
      end
      SAME_ROUND_REPLACE: begin
        c.credit_limit = 96'd1000;
        c.report_first = REASON_CREDIT_LIMIT;
      end
      default: ;
    endcase
    SAME_ROUND_PARTIAL_FILL_REPLACE:
    if (order == SAME_ROUND_NEW) begin
      c.position_limit = 48'd16;
      c.quantity = 32'd2;
      c.report_first = ROUND_POSITION_REASON;
    end
    SAME_ROUND_FULL_FILL:
    case (order)
      SAME_ROUND_NEW: begin
        c.credit_limit = 96'd1000;
        c.quantity = 32'd1;
        c.order_first = REASON_CREDIT_LIMIT;
      end
      SAME_ROUND_DUPLICATE: begin
        c.credit_limit = 96'd1000;
        c.quantity = 32'd1;
      end
      default: begin
        c.credit_limit = 96'd1000;
        c.report_first = REASON_UNKNOWN_ORDER;
      end
    endcase
    SAME_ROUND_FULL_FILL_REPLACE:
    if (order == SAME_ROUND_NEW) begin
      c.position_limit = 48'd13;
      c.quantity = 32'd1;
      c.report_first = ROUND_POSITION_REASON;
    end
    SAME_ROUND_CANCEL_ACK:
    case (order)
      SAME_ROUND_NEW: begin
        c.position_limit = 48'd10;
        c.order_first = ROUND_POSITION_REASON;
      end
      SAME_ROUND_DUPLICATE: c.position_limit = 48'd10;
      default: begin
        c.report_first = REASON_UNKNOWN_ORDER;
        c.order_first  = REASON_CANCEL_PENDING;
      end
    endcase
    SAME_ROUND_REJECT_NEW, SAME_ROUND_UNSOLICITED:
    case (order)
      SAME_ROUND_NEW: begin
        c.position_limit = 48'd10;
        c.order_first = ROUND_POSITION_REASON;
      end
      SAME_ROUND_DUPLICATE: c.position_limit = 48'd10;
      default: c.report_first = REASON_UNKNOWN_ORDER;
    endcase
    default:  // SAME_ROUND_REJECT_REPLACE
    case (order)
      SAME_ROUND_NEW: begin
        c.position_limit = 48'd12;
        c.quantity = 32'd2;
        c.order_first = ROUND_POSITION_REASON;
      end
      SAME_ROUND_REPLACE: begin
        c.position_limit = 48'd12;
        c.quantity = 32'd12;
        c.order_first = REASON_REPLACE_PENDING;
      end
      default: ;
    endcase
  endcase

  // Verdicts that do not depend on the order of arrival
  if (order == SAME_ROUND_DUPLICATE && report != SAME_ROUND_FULL_FILL &&
      report != SAME_ROUND_CANCEL_ACK && report != SAME_ROUND_REJECT_NEW &&
      report != SAME_ROUND_UNSOLICITED) begin
    c.report_first = REASON_DUPLICATE;
    c.order_first  = REASON_DUPLICATE;
  end
  if (order == SAME_ROUND_DUPLICATE && report inside {SAME_ROUND_FULL_FILL, SAME_ROUND_CANCEL_ACK,
                                                      SAME_ROUND_REJECT_NEW, SAME_ROUND_UNSOLICITED})
    c.order_first = REASON_DUPLICATE;
  if ((order == SAME_ROUND_REPLACE || order == SAME_ROUND_CANCEL) && report == SAME_ROUND_ACK_CANCEL)
  begin
    c.report_first = REASON_CANCEL_PENDING;
    c.order_first  = REASON_CANCEL_PENDING;
  end
  if ((order == SAME_ROUND_REPLACE || order == SAME_ROUND_CANCEL) &&
      report == SAME_ROUND_REJECT_CANCEL)
    c.order_first = REASON_CANCEL_PENDING;
  if (order == SAME_ROUND_REPLACE &&
      report inside {SAME_ROUND_PARTIAL_FILL_REPLACE, SAME_ROUND_FULL_FILL_REPLACE}) begin
    c.report_first = REASON_REPLACE_PENDING;
    c.order_first  = REASON_REPLACE_PENDING;
  end
  return c;
endfunction

// Brings K to the state the report answers.
task automatic same_round_prepare(int report, int unsigned account, int unsigned instrument,
                                  bit sell, logic [63:0] id);
  void'(send_new(ROUND_SESSION, account, instrument, sell, id, ROUND_PRICE, 32'd10));
  case (report)
    SAME_ROUND_ACK_REPLACE:
    void'(send_replace(ROUND_SESSION, account, instrument, sell, id, ROUND_PRICE, 32'd4));
    SAME_ROUND_PARTIAL_FILL_REPLACE, SAME_ROUND_FULL_FILL_REPLACE, SAME_ROUND_REJECT_REPLACE:
    void'(send_replace(ROUND_SESSION, account, instrument, sell, id, ROUND_PRICE, 32'd12));
    SAME_ROUND_ACK_CANCEL, SAME_ROUND_CANCEL_ACK, SAME_ROUND_REJECT_CANCEL:
    void'(send_cancel(ROUND_SESSION, account, instrument, sell, id));
    default: ;
  endcase
  wait_sources_idle();
  wait_cycles(4 * PHASES);
endtask

function automatic report_beat_t same_round_report(int report, int unsigned account,
                                                   int unsigned instrument, logic [63:0] id);
  logic [7:0] report_type;
  logic [7:0] request;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [31:0] quantity;
  price = 0;
  quantity = 0;
  case (report)
    SAME_ROUND_ACK_NEW: {report_type, request} = {REPORT_ACK, ORDER_NEW};
    SAME_ROUND_ACK_REPLACE: begin
      {report_type, request} = {REPORT_ACK, ORDER_REPLACE};
      price = ROUND_PRICE;
      quantity = 32'd4;
    end
    SAME_ROUND_ACK_CANCEL: {report_type, request} = {REPORT_ACK, ORDER_CANCEL};
    SAME_ROUND_PARTIAL_FILL, SAME_ROUND_PARTIAL_FILL_REPLACE: begin
      report_type = REPORT_PARTIAL_FILL;
      request = report == SAME_ROUND_PARTIAL_FILL ? ORDER_NEW : ORDER_REPLACE;
      price = 40'sd90;
      quantity = 32'd4;
    end
    SAME_ROUND_FULL_FILL: begin
      {report_type, request} = {REPORT_FULL_FILL, ORDER_NEW};
      price = 40'sd90;
      quantity = 32'd10;
    end
    SAME_ROUND_FULL_FILL_REPLACE: begin
      {report_type, request} = {REPORT_FULL_FILL, ORDER_REPLACE};
      price = ROUND_PRICE;
      quantity = 32'd10;
    end
    SAME_ROUND_CANCEL_ACK: {report_type, request} = {REPORT_CANCEL_ACK, ORDER_CANCEL};
    SAME_ROUND_REJECT_NEW: {report_type, request} = {REPORT_REJECT, ORDER_NEW};
    SAME_ROUND_REJECT_REPLACE: begin
      {report_type, request} = {REPORT_REJECT, ORDER_REPLACE};
      price = ROUND_PRICE;
      quantity = 32'd10;
    end
    SAME_ROUND_REJECT_CANCEL: {report_type, request} = {REPORT_REJECT, ORDER_CANCEL};
    default: {report_type, request} = {REPORT_UNSOLICITED, ORDER_NEW};
  endcase
  return make_report(
      report_type, request, 8'(ROUND_SESSION), 16'(account), 16'(instrument), id, price, quantity
  );
endfunction

function automatic int same_round_order(int order, int unsigned account, int unsigned instrument,
                                        bit sell, logic [63:0] id, logic [63:0] other_id,
                                        same_round_case_t c, longint unsigned at);
  case (order)
    SAME_ROUND_NEW:
    return send_new(
        ROUND_SESSION, account, instrument, sell, other_id, c.price, c.quantity, ANY_PHASE, at
    );
    SAME_ROUND_DUPLICATE:
    return send_new(
        ROUND_SESSION, account, instrument, sell, id, c.price, c.quantity, ANY_PHASE, at
    );
    SAME_ROUND_REPLACE:
    return send_replace(
        ROUND_SESSION, account, instrument, sell, id, c.price, c.quantity, ANY_PHASE, at
    );
    default: return send_cancel(ROUND_SESSION, account, instrument, sell, id, ANY_PHASE, at);
  endcase
endfunction

function automatic int unsigned same_round_account(int order, int arrangement);
  return 8 + order * ROUND_ARRANGEMENTS + arrangement;
endfunction

task automatic same_round_case_run(int report, int order, int arrangement, int unsigned instrument);
  same_round_case_t c;
  int unsigned account;
  bit sell;
  logic [63:0] id;
  logic [63:0] other_id;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int order_tag;
  int report_tag;
  string what;

  c = same_round_case(report, order);
  account = same_round_account(order, arrangement);
  sell = 1'($urandom);
  id = round_fresh_id();
  other_id = round_fresh_id();
  what = $sformatf(
      "%s, order %0d, %s, %s",
      SAME_ROUND_NAMES[report],
      order,
      round_arrangement_name(
          arrangement
      ),
      sell ? "sell" : "buy"
  );
  tb_debug(what);

  same_round_prepare(report, account, instrument, sell, id);

  // THE ROUND
  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  report_tag = send_report(same_round_report(report, account, instrument, id), 1'b1, 0, ANY_PHASE,
                           report_cycle);
  order_tag = same_round_order(order, account, instrument, sell, id, other_id, c, order_cycle);
  round_expect(order_tag, round_reason(
               round_report_applies_first(arrangement) ? c.report_first : c.order_first, sell),
               what);
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  // FINAL STATE
  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_read_order(ROUND_SESSION, id, what);
  if (order == SAME_ROUND_NEW) round_read_order(ROUND_SESSION, other_id, what);

  round_close(ROUND_SESSION, id);
  round_close(ROUND_SESSION, other_id);
  round_sent_ids.delete();
  round_quiet();
endtask

task automatic test_same_round(int report);
  int unsigned instrument;

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  for (int order = 0; order < SAME_ROUND_ORDERS; order++) begin
    same_round_case_t c;
    c = same_round_case(report, order);
    for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
    round_account(same_round_account(order, arrangement), c.position_limit, c.credit_limit);
  end
  round_configure_end();

  for (int order = 0; order < SAME_ROUND_ORDERS; order++)
    for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
      same_round_case_run(report, order, arrangement, instrument);

  round_finish();
endtask
