// ROUND TEST CONSTANTS
// Every round test trades one instrument with a multiplier, tick and lot of 1 around a reference of
// 100, so a quantity q at price p carries a notional of exactly q x p.
localparam logic signed [PRICE_WIDTH-1:0] ROUND_PRICE = 40'sd100;
localparam logic [POSITION_WIDTH-1:0] ROUND_NO_POSITION_LIMIT = 48'd1_000_000_000;
localparam logic [NOTIONAL_WIDTH-1:0] ROUND_NO_CREDIT_LIMIT = 96'd1_000_000_000_000;
localparam logic [7:0] ROUND_POSITION_REASON = 8'hff;  // long or short limit, by side
localparam int unsigned ROUND_SESSION = 1;

// Arrangements of the report and the order of one case
localparam int ROUND_REPORT_FIRST = 0;
localparam int ROUND_ORDER_FIRST = 1;
localparam int ROUND_TIE = 2;
localparam int ROUND_REPORT_WINDOW_BEFORE = 3;
localparam int ROUND_ORDER_WINDOW_BEFORE = 4;
localparam int ROUND_ARRANGEMENTS = 5;

int unsigned round_checks_open;
logic [63:0] round_next_id = 64'd50_000;
logic [63:0] round_sent_ids[$];  // new orders of the current case

function automatic string round_arrangement_name(int arrangement);
  case (arrangement)
    ROUND_REPORT_FIRST: return "report first";
    ROUND_ORDER_FIRST: return "order first";
    ROUND_TIE: return "same cycle";
    ROUND_REPORT_WINDOW_BEFORE: return "report in the window before";
    default: return "order in the window before";
  endcase
endfunction

// The report applies first in every arrangement except the two with the order ahead.
function automatic bit round_report_applies_first(int arrangement);
  return arrangement != ROUND_ORDER_FIRST && arrangement != ROUND_ORDER_WINDOW_BEFORE;
endfunction

function automatic logic [63:0] round_fresh_id();
  return round_next_id++;
endfunction

// An unused client order id of the session whose key folds into the given open-order set.
function automatic logic [63:0] round_id_in_set(int unsigned session, int unsigned set);
  logic [63:0] id;
  id = round_next_id;
  while (erd_model_pkg::open_set_of(SESSION_INDEX_WIDTH'(session), id) != set) id++;
  round_next_id = id + 1;
  return id;
endfunction

// SET-UP
task automatic round_instrument(int unsigned index);
  load_instrument(index, make_instrument(24'd1, 32'd1, 32'd1));
  load_reference(index, ROUND_PRICE, tod_ns);
endtask

task automatic round_account(int unsigned index, logic [POSITION_WIDTH-1:0] position_limit,
                             logic [NOTIONAL_WIDTH-1:0] credit_limit);
  account_row_t row;
  row = make_account(3'd0);
  row.long_limit = position_limit;
  row.short_limit = position_limit;
  row.credit_limit = credit_limit;
  load_account(index, row);
endtask

// Configuration tables take direct writes only while the gate is disabled.
task automatic round_configure_begin();
  set_enable(1'b0);
endtask

task automatic round_configure_end();
  set_enable(1'b1);
  wait_cycles(4 * PHASES);
endtask

// SCHEDULING
// First phase-0 cycle at least `ahead` cycles from now.
function automatic longint unsigned round_window_at(int unsigned ahead);
  longint unsigned at;
  at = cycle + longint'(ahead);
  while (phase_of(at) != 0) at++;
  return at;
endfunction

// Report and order cycles of one arrangement, from the start of a window. The phases inside one
// window are drawn, so each seed places the pair differently.
function automatic void round_cycles(int arrangement, longint unsigned window_start,
                                     output longint unsigned report_cycle,
                                     output longint unsigned order_cycle);
  longint unsigned early;
  longint unsigned late;
  early = longint'($urandom_range(2));
  late  = longint'($urandom_range(3, 32'(early) + 1));
  case (arrangement)
    ROUND_REPORT_FIRST: begin
      report_cycle = window_start + early;
      order_cycle  = window_start + late;
    end
    ROUND_ORDER_FIRST: begin
      order_cycle  = window_start + early;
      report_cycle = window_start + late;
    end
    ROUND_TIE: begin
      report_cycle = window_start + longint'($urandom_range(3));
      order_cycle  = report_cycle;
    end
    ROUND_REPORT_WINDOW_BEFORE: begin
      report_cycle = window_start + 3;
      order_cycle  = window_start + 4;
    end
    default: begin
      order_cycle  = window_start + 3;
      report_cycle = window_start + 4;
    end
  endcase
endfunction

task automatic round_check_taken(int order_tag, int report_tag, longint unsigned order_cycle,
                                 longint unsigned report_cycle, string what);
  longint unsigned taken;
  wait_taken(order_tag, taken);
  if (taken != order_cycle)
    tb_error($sformatf("%s: order taken at %0d, planned for %0d", what, taken, order_cycle));
  while (!u_report_source.was_taken(report_tag)) @(posedge clk);
  if (u_report_source.taken_cycle[report_tag] != report_cycle)
    tb_error($sformatf(
             "%s: report taken at %0d, planned for %0d",
             what,
             u_report_source.taken_cycle[report_tag],
             report_cycle
             ));
endtask

// VERDICT CHECKS
// The case's own expectation is held against the model's verdict, so that a case that no longer
// separates the two orders of arrival is noticed, and against the gate's verdict directly.
function automatic logic [7:0] round_reason(logic [7:0] reason, bit sell);
  if (reason != ROUND_POSITION_REASON) return reason;
  return sell ? REASON_SHORT_LIMIT : REASON_LONG_LIMIT;
endfunction

task automatic round_check(int tag, logic [7:0] reason, string what);
  longint unsigned t0;
  bit found;
  logic [SEQUENCE_WIDTH-1:0] sequence_number;
  logic [REASON_WIDTH:0] expected;

  expected = {reason == REASON_NONE, reason};
  wait_taken(tag, t0);
  wait_until_cycle(t0 + 3);
  found = 1'b0;
  sequence_number = '0;
  foreach (model.verdict_q[index]) begin
    if (!found && model.verdict_q[index].cycle == t0 + longint'(VERDICT_LATENCY)) begin
      found = 1'b1;
      sequence_number = model.verdict_q[index].sequence_number;
      if (model.verdict_q[index].reason != reason || model.verdict_q[index].accept != expected[8])
        tb_error($sformatf(
                 "%s: the model decides reason %02h, the case expects %02h",
                 what,
                 model.verdict_q[index].reason,
                 reason
                 ));
    end
  end
  if (!found) begin
    tb_error($sformatf("%s: the model holds no verdict for the order taken at %0d", what, t0));
  end else begin
    wait_until_cycle(t0 + longint'(VERDICT_LATENCY) + 2);
    if (!u_scoreboard.verdict_log.exists(sequence_number))
      tb_error($sformatf("%s: no verdict with sequence %0d", what, sequence_number));
    else if (u_scoreboard.verdict_log[sequence_number] !== expected)
      tb_error($sformatf(
               "%s: gate verdict accept %0b reason %02h, expected reason %02h",
               what,
               u_scoreboard.verdict_log[sequence_number][REASON_WIDTH],
               u_scoreboard.verdict_log[sequence_number][REASON_WIDTH-1:0],
               reason
               ));
  end
  round_checks_open--;
endtask

// Returns at once. The check runs beside the stimulus until the verdict has been seen.
task automatic round_expect(int tag, logic [7:0] reason, string what);
  round_checks_open++;
  fork
    automatic int check_tag = tag;
    automatic logic [7:0] check_reason = reason;
    automatic string check_what = what;
    round_check(check_tag, check_reason, check_what);
  join_none
endtask

task automatic round_wait_checks();
  while (round_checks_open != 0) @(posedge clk);
endtask

// TABLE READ-BACK
// State reads are exact in the model only once traffic has settled.
task automatic round_settle();
  wait_sources_idle();
  round_wait_checks();
  wait_cycles(32'(erd_model_pkg::COUNTER_SETTLE) + 2 * PHASES);
endtask

task automatic round_read_position(int unsigned account, int unsigned instrument, string what);
  image_t image;
  logic [1:0] resp;
  position_entry_t entry;
  bit model_has;
  bit found;
  longint net;
  longint unsigned open_buy;
  longint unsigned open_sell;
  int unsigned set;

  model_has = model.get_position(16'(account), 16'(instrument), net, open_buy, open_sell);
  set = erd_model_pkg::position_set_of(16'(account), 16'(instrument));
  found = 1'b0;
  entry = '0;
  for (int unsigned way = 0; way < WAYS && !found; way++) begin
    table_read(TABLE_POSITION, set, image, resp, way);
    if (resp !== RESP_OKAY) tb_error($sformatf("%s: position read refused", what));
    entry = image[POSITION_ENTRY_WIDTH-1:0];
    found = entry.valid && entry.account == 16'(account) && entry.instrument == 16'(instrument);
  end
  if (found != model_has)
    tb_error($sformatf("%s: position entry present %0b, model %0b", what, found, model_has));
  else if (found && (longint'(entry.net) != net || longint'(entry.open_buy) != open_buy ||
                     longint'(entry.open_sell) != open_sell))
    tb_error($sformatf(
             "%s: position net %0d buy %0d sell %0d, model %0d %0d %0d",
             what,
             longint'(entry.net),
             entry.open_buy,
             entry.open_sell,
             net,
             open_buy,
             open_sell
             ));
endtask

task automatic round_read_account(int unsigned account, string what);
  image_t image;
  logic [1:0] resp;
  account_state_t state;
  logic [NOTIONAL_WIDTH-1:0] open_notional;
  logic [NOTIONAL_WIDTH-1:0] executed_notional;

  model.get_account(16'(account), open_notional, executed_notional);
  table_read(TABLE_ACCOUNT_STATE, account, image, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: account state read refused", what));
  state = image[ACCOUNT_STATE_WIDTH-1:0];
  if (state.open_notional != open_notional || state.executed_notional != executed_notional)
    tb_error($sformatf(
             "%s: account open %0d executed %0d, model %0d %0d",
             what,
             state.open_notional,
             state.executed_notional,
             open_notional,
             executed_notional
             ));
endtask

// Only the fields the specification defines are compared here; requested terms matter only while
// a replace is pending.
task automatic round_read_order(int unsigned session, logic [63:0] id, string what);
  image_t image;
  logic [1:0] resp;
  order_entry_t entry;
  order_entry_t expected;
  bit model_has;
  bit found;
  int unsigned set;

  model_has = model.get_order(8'(session), id, expected);
  set = erd_model_pkg::open_set_of(SESSION_INDEX_WIDTH'(session), id);
  found = 1'b0;
  entry = '0;
  for (int unsigned way = 0; way < WAYS && !found; way++) begin
    table_read(TABLE_OPEN_ORDER, set, image, resp, way);
    if (resp !== RESP_OKAY) tb_error($sformatf("%s: open-order read refused", what));
    entry = image[ORDER_ENTRY_WIDTH-1:0];
    found = entry.valid && entry.session == SESSION_INDEX_WIDTH'(session) &&
        entry.client_order_id == id;
  end
  if (found != model_has) begin
    tb_error($sformatf("%s: open order %0d present %0b, model %0b", what, id, found, model_has));
  end else if (found) begin
    if (!expected.replace_pending) begin
      entry.requested = '0;
      expected.requested = '0;
    end
    if (entry !== expected)
      tb_error($sformatf(
               "%s: open order %0d\n  seen     %0h\n  expected %0h", what, id, entry, expected));
  end
endtask

// CLEAN-UP
// Closes an entry the model holds open, so the next case starts from empty sets.
task automatic round_close(int unsigned session, logic [63:0] id);
  order_entry_t entry;
  if (model.get_order(8'(session), id, entry))
    void'(send_answer(
        REPORT_UNSOLICITED, ORDER_NEW, session, 32'(entry.account), 32'(entry.instrument), id
    ));
endtask

// Closes every order of the case, so that open-order sets do not fill across cases.
task automatic round_close_all();
  bit closed[logic [63:0]];
  foreach (round_sent_ids[index])
    if (!closed.exists(round_sent_ids[index])) begin
      round_close(ROUND_SESSION, round_sent_ids[index]);
      closed[round_sent_ids[index]] = 1'b1;
    end
  round_sent_ids.delete();
  round_quiet();
endtask

task automatic round_finish();
  round_wait_checks();
  drain();
  final_checks();
endtask

// ORDER HELPERS
function automatic int round_new(int unsigned account, int unsigned instrument, bit sell,
                                 logic [63:0] id, logic [31:0] quantity, longint unsigned at = 0,
                                 logic signed [PRICE_WIDTH-1:0] price = ROUND_PRICE);
  round_sent_ids.push_back(id);
  return send_new(ROUND_SESSION, account, instrument, sell, id, price, quantity, ANY_PHASE, at);
endfunction

function automatic int round_replace(
    int unsigned account, int unsigned instrument, bit sell, logic [63:0] id, logic [31:0] quantity,
    longint unsigned at = 0, logic signed [PRICE_WIDTH-1:0] price = ROUND_PRICE);
  return send_replace(ROUND_SESSION, account, instrument, sell, id, price, quantity, ANY_PHASE, at);
endfunction

function automatic int round_report(logic [7:0] report_type, logic [7:0] request,
                                    int unsigned account, int unsigned instrument, logic [63:0] id,
                                    logic [31:0] quantity = 0, longint unsigned at = 0,
                                    logic signed [PRICE_WIDTH-1:0] price = ROUND_PRICE);
  return send_answer(report_type, request, ROUND_SESSION, account, instrument, id, price, quantity,
                     ANY_PHASE, at);
endfunction

// Cycle of the given phase in the window that starts `windows` windows after window_start.
function automatic longint unsigned round_slot(longint unsigned window_start, int unsigned windows,
                                               int unsigned phase);
  return window_start + longint'(PHASES * windows + phase);
endfunction

task automatic round_quiet();
  wait_sources_idle();
  wait_cycles(4 * PHASES);
endtask
