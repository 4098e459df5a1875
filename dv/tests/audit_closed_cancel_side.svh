localparam int unsigned CLOSED_ACCOUNT = 1;
localparam int unsigned CLOSED_INSTRUMENT = 0;
localparam int unsigned CLOSED_SESSION = 0;
localparam logic [31:0] CLOSED_BASE_QUANTITY = 32'd30;
localparam logic [31:0] CLOSED_BASE_FILL = 32'd20;
localparam logic [31:0] CLOSED_ENTRY_QUANTITY = 32'd5;
localparam logic [31:0] CLOSED_REPLACE_QUANTITY = 32'd4;  // below the entry's, so dQ and dR < 0

// Arrangements of the closing report and the cancel or replace
localparam int CLOSED_SAME_WINDOW = 0;  // report first, order one or two cycles later
localparam int CLOSED_SAME_CYCLE = 1;
localparam int CLOSED_WINDOW_BEFORE = 2;  // report in the window before the order's
localparam int CLOSED_ORDER_FIRST = 3;

typedef struct {
  string name;
  int arrangement;
  int unsigned report_phase;
  int unsigned order_phase;
  logic [7:0] closer;  // report type that closes the entry
  logic [7:0] order_type;
  bit entry_sell;
} closed_case_t;

audit_record_t closed_records[$];

// Keeps the verdict records of the account, for the case's own check next to the model's.
task automatic closed_watch_audit();
  fork
    begin
      logic [BEAT_WIDTH-1:0] beat0;
      bit mid;
      audit_record_t record;
      mid = 1'b0;
      forever begin
        @(posedge clk);
        if (!(m_audit_tvalid && m_audit_tready)) continue;
        if (!mid) begin
          beat0 = m_audit_tdata;
          mid   = 1'b1;
        end else begin
          record = {m_audit_tdata, beat0};
          mid = 1'b0;
          if (record.kind == AUDIT_VERDICT && record.account == 16'(CLOSED_ACCOUNT))
            closed_records.push_back(record);
        end
      end
    end
  join_none
endtask

function automatic logic [47:0] closed_worst(bit sell, longint net, longint unsigned open_buy,
                                             longint unsigned open_sell);
  return sell ? 48'(longint'(open_sell) - net) : 48'(net + longint'(open_buy));
endfunction

function automatic string closed_closer_name(logic [7:0] closer);
  case (closer)
    REPORT_CANCEL_ACK: return "cancel ack";
    REPORT_FULL_FILL: return "full fill";
    REPORT_UNSOLICITED: return "unsolicited cancel";
    default: return "exchange reject";
  endcase
endfunction

function automatic string closed_side_name(bit sell);
  if (sell) return "sell";
  return "buy";
endfunction

function automatic string closed_order_name(logic [7:0] order_type);
  if (order_type == ORDER_CANCEL) return "cancel";
  return "replace";
endfunction

function automatic logic [7:0] closed_closer_request(logic [7:0] closer);
  return closer == REPORT_CANCEL_ACK ? ORDER_CANCEL : ORDER_NEW;
endfunction

task automatic closed_place(string name, string what, int tag, longint unsigned planned,
                            bit report = 1'b0);
  longint unsigned taken;
  if (report) u_report_source.wait_taken(tag, taken);
  else wait_taken(tag, taken);
  if (taken != planned)
    tb_error($sformatf("%s: %s taken at %0d, planned for %0d", name, what, taken, planned));
endtask

// An entry of 5 on one side is closed by a report shortly before a cancel or replace that names it
// with the other side. Once the report has applied, the order matches nothing, so its figures are
// taken on its own side. With the order ahead of the report, it matches and shows the entry's side.
// The account's position is kept here as well, from the rules alone, and net carries over from one
// case to the next.
task automatic closed_case(closed_case_t trial, ref logic [63:0] next_id, ref longint net);
  logic [63:0] base_id;
  logic [63:0] entry_id;
  longint signed_step;
  longint net_before;
  longint unsigned open_buy;
  longint unsigned open_sell;
  longint unsigned window;
  longint unsigned report_at;
  longint unsigned order_at;
  logic [47:0] expected;
  logic [7:0] reason;
  logic signed [PRICE_WIDTH-1:0] price;
  bit matched;
  bit figure_sell;
  bit found;
  string relation;
  int report_tag;
  int order_tag;
  int entry_tag;
  order_entry_t entry;

  base_id  = next_id;
  entry_id = next_id + 1;
  next_id += 2;
  price = good_price(CLOSED_INSTRUMENT);
  signed_step = trial.entry_sell ? -1 : 1;

  // OPEN POSITION
  // Net 20 and 10 open on the entry's side, then the entry of 5 on the same side.
  window = round_window_at(8);
  void'(send_new(
      CLOSED_SESSION,
      CLOSED_ACCOUNT,
      CLOSED_INSTRUMENT,
      trial.entry_sell,
      base_id,
      price,
      CLOSED_BASE_QUANTITY,
      ANY_PHASE,
      window
  ));
  void'(send_fill(
      CLOSED_SESSION,
      CLOSED_ACCOUNT,
      CLOSED_INSTRUMENT,
      base_id,
      price,
      CLOSED_BASE_FILL,
      1'b0,
      ORDER_NEW,
      ANY_PHASE,
      window + PHASES
  ));
  window += 2 * PHASES;
  entry_tag = send_new(
      CLOSED_SESSION,
      CLOSED_ACCOUNT,
      CLOSED_INSTRUMENT,
      trial.entry_sell,
      entry_id,
      price,
      CLOSED_ENTRY_QUANTITY,
      ANY_PHASE,
      window
  );
  round_expect(entry_tag, REASON_NONE, {trial.name, ": entry"});

  // CLOSE AND NAME
  window += 2 * PHASES;
  case (trial.arrangement)
    CLOSED_WINDOW_BEFORE: report_at = window - PHASES + trial.report_phase;
    default: report_at = window + trial.report_phase;
  endcase
  order_at = window + trial.order_phase;
  report_tag = send_answer(
      trial.closer,
      closed_closer_request(
          trial.closer
      ),
      CLOSED_SESSION,
      CLOSED_ACCOUNT,
      CLOSED_INSTRUMENT,
      entry_id,
      price,
      trial.closer == REPORT_FULL_FILL ? CLOSED_ENTRY_QUANTITY : 32'd0,
      ANY_PHASE,
      report_at
  );
  if (trial.order_type == ORDER_CANCEL)
    order_tag = send_cancel(
        CLOSED_SESSION,
        CLOSED_ACCOUNT,
        CLOSED_INSTRUMENT,
        !trial.entry_sell,
        entry_id,
        ANY_PHASE,
        order_at
    );
  else
    order_tag = send_replace(
        CLOSED_SESSION,
        CLOSED_ACCOUNT,
        CLOSED_INSTRUMENT,
        !trial.entry_sell,
        entry_id,
        price,
        CLOSED_REPLACE_QUANTITY,
        ANY_PHASE,
        order_at
    );

  // EXPECTED FIGURES
  matched = trial.arrangement == CLOSED_ORDER_FIRST;
  net_before = net + signed_step * longint'(CLOSED_BASE_FILL);
  open_buy = 0;
  open_sell = 0;
  if (!matched && trial.closer == REPORT_FULL_FILL)
    net_before += signed_step * longint'(CLOSED_ENTRY_QUANTITY);
  if (trial.entry_sell)
    open_sell = longint'(CLOSED_BASE_QUANTITY - CLOSED_BASE_FILL) +
        (matched ? longint'(CLOSED_ENTRY_QUANTITY) : 0);
  else
    open_buy = longint'(CLOSED_BASE_QUANTITY - CLOSED_BASE_FILL) +
        (matched ? longint'(CLOSED_ENTRY_QUANTITY) : 0);
  figure_sell = matched ? trial.entry_sell : !trial.entry_sell;
  expected = closed_worst(figure_sell, net_before, open_buy, open_sell);
  reason = matched ? REASON_NONE : REASON_UNKNOWN_ORDER;
  round_expect(order_tag, reason, trial.name);
  closed_place(trial.name, "closing report", report_tag, report_at, 1'b1);
  closed_place(trial.name, "order", order_tag, order_at);
  net += signed_step * longint'(CLOSED_BASE_FILL);
  if (trial.closer == REPORT_FULL_FILL) net += signed_step * longint'(CLOSED_ENTRY_QUANTITY);

  // CLEAN-UP
  // The base order, and an entry that a replace keeps open, close with an unsolicited cancel.
  round_wait_checks();
  void'(send_answer(
      REPORT_UNSOLICITED, ORDER_NEW, CLOSED_SESSION, CLOSED_ACCOUNT, CLOSED_INSTRUMENT, base_id
  ));
  if (model.get_order(8'(CLOSED_SESSION), entry_id, entry))
    void'(send_answer(
        REPORT_UNSOLICITED, ORDER_NEW, CLOSED_SESSION, CLOSED_ACCOUNT, CLOSED_INSTRUMENT, entry_id
    ));
  wait_sources_idle();
  wait_cycles(4 * PHASES);

  // OWN CHECK
  relation = "after a report closed its";
  if (matched) relation = "naming its";
  found = 1'b0;
  foreach (closed_records[index]) begin
    if (closed_records[index].client_order_id != entry_id ||
        closed_records[index].event_type != trial.order_type[3:0])
      continue;
    found = 1'b1;
    if (closed_records[index].position_before !== expected ||
        closed_records[index].position_after !== expected)
      tb_error($sformatf(
               "%s: %s of id %0h (%s) %s %s entry, position figures %h -> %h, expected %h -> %h (net %0d, open buy %0d, open sell %0d, %s side)",
               trial.name,
               closed_order_name(
                   trial.order_type
               ),
               entry_id,
               closed_side_name(
                   !trial.entry_sell
               ),
               relation,
               closed_side_name(
                   trial.entry_sell
               ),
               closed_records[index].position_before,
               closed_records[index].position_after,
               expected,
               expected,
               net_before,
               open_buy,
               open_sell,
               closed_side_name(
                   figure_sell
               )
               ));
  end
  if (!found) tb_error($sformatf("%s: no verdict record of the order", trial.name));
  closed_records.delete();
endtask

task automatic test_audit_closed_cancel_side();
  closed_case_t cases[$];
  logic [7:0] closers[4] = '{
      REPORT_CANCEL_ACK,
      REPORT_FULL_FILL,
      REPORT_UNSOLICITED,
      REPORT_REJECT
  };
  logic [7:0] kinds[2] = '{ORDER_CANCEL, ORDER_REPLACE};
  int unsigned same_window[4][2] = '{'{0, 1}, '{0, 2}, '{1, 2}, '{1, 3}};
  logic [63:0] next_id = 64'h0d16_0000;
  longint net = 0;
  closed_case_t trial;

  // CASES
  // The report and the order share a window in the first group. The rest place the report in the
  // same cycle, in the window before, or after the order.
  foreach (closers[closer])
    foreach (kinds[kind])
      for (int sell = 0; sell < 2; sell++) begin
        trial.closer = closers[closer];
        trial.order_type = kinds[kind];
        trial.entry_sell = 1'(sell);
        foreach (same_window[index]) begin
          trial.arrangement = CLOSED_SAME_WINDOW;
          trial.report_phase = same_window[index][0];
          trial.order_phase = same_window[index][1];
          trial.name = $sformatf(
              "%s of a %s entry at phase %0d, %s at phase %0d of the same window",
              closed_closer_name(
                  trial.closer
              ),
              closed_side_name(
                  trial.entry_sell
              ),
              trial.report_phase,
              closed_order_name(
                  trial.order_type
              ),
              trial.order_phase
          );
          cases.push_back(trial);
        end
        if (closer < 2) begin
          trial.arrangement = CLOSED_SAME_CYCLE;
          trial.report_phase = 2;
          trial.order_phase = 2;
          trial.name = $sformatf(
              "%s of a %s entry and a %s in one cycle",
              closed_closer_name(
                  trial.closer
              ),
              closed_side_name(
                  trial.entry_sell
              ),
              closed_order_name(
                  trial.order_type
              )
          );
          cases.push_back(trial);
          for (int unsigned phase = 0; phase < PHASES; phase += 3) begin
            trial.arrangement = CLOSED_WINDOW_BEFORE;
            trial.report_phase = phase;
            trial.order_phase = phase == 0 ? 1 : 0;
            trial.name = $sformatf(
                "%s of a %s entry at phase %0d, a %s at phase %0d of the next window",
                closed_closer_name(
                    trial.closer
                ),
                closed_side_name(
                    trial.entry_sell
                ),
                trial.report_phase,
                closed_order_name(
                    trial.order_type
                ),
                trial.order_phase
            );
            cases.push_back(trial);
          end
          trial.arrangement = CLOSED_ORDER_FIRST;
          trial.report_phase = 1;
          trial.order_phase = 0;
          trial.name = $sformatf(
              "%s at phase 0 naming a %s entry, %s at phase 1",
              closed_order_name(
                  trial.order_type
              ),
              closed_side_name(
                  trial.entry_sell
              ),
              closed_closer_name(
                  trial.closer
              )
          );
          cases.push_back(trial);
        end
      end

  start_gate();
  start_of_day(8, 8, 4);
  closed_watch_audit();

  foreach (cases[index]) closed_case(cases[index], next_id, net);
  tb_note($sformatf("audit_closed_cancel_side: %0d cases, net %0d at the end", cases.size(), net));

  round_finish();
endtask
