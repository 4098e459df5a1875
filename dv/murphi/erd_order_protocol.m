const
  LEAVES_MAX: 3;
  PRICE_MAX: 2;
  CHANNEL_DEPTH: 7;
  KILL_EVENTS_MAX: 3;     -- kill, release, kill again in one order life

  -- Variant switches, rewritten by model.mk for the variant runs
  REPLACE_TOTAL: 1;       -- 1 exchange takes fills the gate had not seen off a replace, 0 literal quantity
  KEY_REUSE: 0;           -- 1 key reused after close, 2 the same but the exchange rejects a used key
  CANCEL_RULE_CHANGE: 1;  -- 1 walker skips a pending cancel, every cancel reject rearms it
  REQUEST_TAKES_FILLS: 0; -- 1 fills also reduce the requested terms of a pending replace
  UNEXPECTED_IS_ERROR: 1; -- 0 applies the rules to an unexpected report instead of failing

type
  leaves_t: 0..LEAVES_MAX;
  fill_t: 1..LEAVES_MAX;
  price_t: 1..PRICE_MAX;
  notional_t: 0..LEAVES_MAX * PRICE_MAX;
  count_t: 0..CHANNEL_DEPTH;
  slot_t: 0..CHANNEL_DEPTH - 1;

  request_t: enum { REQ_NEW, REQ_CANCEL, REQ_REPLACE };
  report_t: enum { REP_ACK, REP_FILL, REP_CANCEL_ACK, REP_REJECT, REP_UNSOLICITED };

  terms_t: record
    price: price_t;
    leaves: leaves_t;
  end;

  request_msg_t: record
    kind: request_t;
    terms: terms_t;       -- new and replace
    unseen: leaves_t;     -- replace: fills not yet applied by the gate when it accepted
  end;

  report_msg_t: record
    kind: report_t;
    answers: request_t;   -- ack and reject
    terms: terms_t;       -- ack and reject of a replace
    fill: fill_t;         -- fill
  end;

  entry_t: record
    valid: boolean;
    acknowledged: boolean;
    replace_pending: boolean;
    cancel_pending: boolean;
    cancel_requested: boolean;
    live: terms_t;
    req: terms_t;
  end;

var
  -- GATE
  gate: entry_t;
  killed: boolean;
  kill_events: 0..KILL_EVENTS_MAX;
  walk: boolean;          -- walker lap still to visit this set
  key_used: boolean;

  -- EXCHANGE
  exchange_open: boolean;
  exchange_terms: terms_t;
  exchange_key_used: boolean;

  -- CHANNELS
  c2x: array [slot_t] of request_msg_t;
  c2x_count: count_t;
  x2g: array [slot_t] of report_msg_t;
  x2g_count: count_t;

-- CHANNEL HELPERS

procedure send_request(kind: request_t; price: price_t; leaves: leaves_t; unseen: leaves_t);
begin
  assert c2x_count < CHANNEL_DEPTH "client to exchange channel overflow";
  undefine c2x[c2x_count];
  c2x[c2x_count].kind := kind;
  if kind != REQ_CANCEL then
    c2x[c2x_count].terms.price := price;
    c2x[c2x_count].terms.leaves := leaves;
  end;
  if kind = REQ_REPLACE then
    c2x[c2x_count].unseen := unseen;
  end;
  c2x_count := c2x_count + 1;
end;

procedure pop_request();
begin
  for i: slot_t do
    if i < CHANNEL_DEPTH - 1 then
      c2x[i] := c2x[i + 1];
    end;
  end;
  undefine c2x[CHANNEL_DEPTH - 1];
  c2x_count := c2x_count - 1;
end;

procedure send_report(kind: report_t; answers: request_t; price: price_t; leaves: leaves_t; fill: leaves_t);
begin
  assert x2g_count < CHANNEL_DEPTH "exchange to gate channel overflow";
  undefine x2g[x2g_count];
  x2g[x2g_count].kind := kind;
  if kind = REP_ACK | kind = REP_REJECT then
    x2g[x2g_count].answers := answers;
    if answers = REQ_REPLACE then
      x2g[x2g_count].terms.price := price;
      x2g[x2g_count].terms.leaves := leaves;
    end;
  end;
  if kind = REP_FILL then
    x2g[x2g_count].fill := fill;
  end;
  x2g_count := x2g_count + 1;
end;

procedure pop_report();
begin
  for i: slot_t do
    if i < CHANNEL_DEPTH - 1 then
      x2g[i] := x2g[i + 1];
    end;
  end;
  undefine x2g[CHANNEL_DEPTH - 1];
  x2g_count := x2g_count - 1;
end;

-- RESERVATION

function min_leaves(a: leaves_t; b: leaves_t): leaves_t;
begin
  if a < b then return a; else return b; end;
end;

function reserved_quantity(): leaves_t;
begin
  if !gate.valid then return 0; end;
  if gate.replace_pending & gate.req.leaves > gate.live.leaves then
    return gate.req.leaves;
  end;
  return gate.live.leaves;
end;

function notional(t: terms_t): notional_t;
begin
  return t.leaves * t.price;
end;

function reserved_notional(): notional_t;
begin
  if !gate.valid then return 0; end;
  if gate.replace_pending & notional(gate.req) > notional(gate.live) then
    return notional(gate.req);
  end;
  return notional(gate.live);
end;

function exchange_quantity(): leaves_t;
begin
  if exchange_open then return exchange_terms.leaves; else return 0; end;
end;

function exchange_notional(): notional_t;
begin
  if exchange_open then return notional(exchange_terms); else return 0; end;
end;

function unseen_fills(): leaves_t;
var total: 0..LEAVES_MAX * CHANNEL_DEPTH;
begin
  total := 0;
  for i: slot_t do
    if i < x2g_count then
      if x2g[i].kind = REP_FILL then
        total := total + x2g[i].fill;
      end;
    end;
  end;
  if total > LEAVES_MAX then return LEAVES_MAX; end;
  return total;
end;

function request_in_flight(kind: request_t): boolean;
begin
  for i: slot_t do
    if i < c2x_count then
      if c2x[i].kind = kind then return true; end;
    end;
  end;
  return false;
end;

function cancel_reject_in_flight(): boolean;
begin
  for i: slot_t do
    if i < x2g_count then
      if x2g[i].kind = REP_REJECT then
        if x2g[i].answers = REQ_CANCEL then return true; end;
      end;
    end;
  end;
  return false;
end;

-- GATE ENTRY

procedure close_entry();
begin
  undefine gate;
  gate.valid := false;
end;

procedure take_fill(var t: terms_t; fill: fill_t);
begin
  t.leaves := t.leaves - min_leaves(fill, t.leaves);
end;

function report_expected(m: report_msg_t): boolean;
begin
  if !gate.valid then return true; end;
  switch m.kind
  case REP_ACK, REP_REJECT:
    switch m.answers
    case REQ_NEW: return !gate.acknowledged;
    case REQ_REPLACE: return gate.replace_pending;
    case REQ_CANCEL: return gate.cancel_pending;
    end;
  case REP_FILL: return gate.acknowledged & m.fill <= gate.live.leaves;
  case REP_CANCEL_ACK: return gate.cancel_pending;
  case REP_UNSOLICITED: return gate.acknowledged;
  end;
  return false;
end;

procedure gate_report(m: report_msg_t);
begin
  -- Unknown order, counted only
  if !gate.valid then return; end;

  switch m.kind
  case REP_ACK:
    switch m.answers
    case REQ_NEW:
      gate.acknowledged := true;
    case REQ_REPLACE:
      gate.live := m.terms;
      gate.replace_pending := false;
      undefine gate.req;
      if gate.live.leaves = 0 then close_entry(); end;
    case REQ_CANCEL:
      -- counted only
    end;

  case REP_FILL:
    take_fill(gate.live, m.fill);
    if gate.replace_pending & REQUEST_TAKES_FILLS = 1 then
      take_fill(gate.req, m.fill);
    end;
    if gate.live.leaves = 0 & !gate.replace_pending then close_entry(); end;

  case REP_CANCEL_ACK:
    close_entry();

  case REP_UNSOLICITED:
    close_entry();

  case REP_REJECT:
    switch m.answers
    case REQ_NEW:
      close_entry();
    case REQ_REPLACE:
      gate.live := m.terms;
      gate.replace_pending := false;
      undefine gate.req;
      if gate.live.leaves = 0 then close_entry(); end;
    case REQ_CANCEL:
      gate.cancel_pending := false;
      if CANCEL_RULE_CHANGE = 1 then
        gate.cancel_requested := false;
        if killed then walk := true; end;
      elsif gate.cancel_requested then
        gate.cancel_requested := false;
        if killed then walk := true; end;
      end;
    end;
  end;
end;

-- EXCHANGE ORDER

procedure exchange_close();
begin
  exchange_open := false;
  undefine exchange_terms;
end;

procedure exchange_fill(fill: fill_t);
begin
  exchange_terms.leaves := exchange_terms.leaves - fill;
  send_report(REP_FILL, REQ_NEW, 1, 0, fill);
  if exchange_terms.leaves = 0 then exchange_close(); end;

  -- A replace still queued at the exchange has not seen this fill
  for i: slot_t do
    if i < c2x_count then
      if c2x[i].kind = REQ_REPLACE then
        if c2x[i].unseen + fill > LEAVES_MAX then
          c2x[i].unseen := LEAVES_MAX;
        else
          c2x[i].unseen := c2x[i].unseen + fill;
        end;
      end;
    end;
  end;
end;

function replaced_leaves(m: request_msg_t): leaves_t;
begin
  if REPLACE_TOTAL = 1 then
    if m.unseen >= m.terms.leaves then return 0; end;
    return m.terms.leaves - m.unseen;
  end;
  return m.terms.leaves;
end;

function x2g_room(): count_t;
begin
  return CHANNEL_DEPTH - x2g_count;
end;

function quiescent(): boolean;
begin
  return c2x_count = 0 & x2g_count = 0;
end;

-- START

startstate "idle"
begin
  undefine gate;
  gate.valid := false;
  killed := false;
  kill_events := 0;
  walk := false;
  key_used := false;
  exchange_open := false;
  undefine exchange_terms;
  exchange_key_used := false;
  undefine c2x;
  c2x_count := 0;
  undefine x2g;
  x2g_count := 0;
end;

-- CLIENT REQUESTS ACCEPTED BY THE GATE

ruleset p: price_t; q: fill_t do
  rule "client new"
    !gate.valid & !killed & (!key_used | KEY_REUSE != 0) & c2x_count < CHANNEL_DEPTH
  ==>
  begin
    undefine gate;
    gate.valid := true;
    gate.acknowledged := false;
    gate.replace_pending := false;
    gate.cancel_pending := false;
    gate.cancel_requested := false;
    gate.live.price := p;
    gate.live.leaves := q;
    key_used := true;
    send_request(REQ_NEW, p, q, 0);
  end;

  rule "client replace"
    gate.valid & !killed & !gate.cancel_pending & !gate.replace_pending & c2x_count < CHANNEL_DEPTH
  ==>
  begin
    gate.replace_pending := true;
    gate.req.price := p;
    gate.req.leaves := q;
    send_request(REQ_REPLACE, p, q, unseen_fills());
  end;
end;

rule "client cancel"
  gate.valid & !killed & !gate.cancel_pending & c2x_count < CHANNEL_DEPTH
==>
begin
  gate.cancel_pending := true;
  send_request(REQ_CANCEL, 1, 0, 0);
end;

-- KILL AND WALKER

rule "kill"
  !killed & kill_events < KILL_EVENTS_MAX
==>
begin
  killed := true;
  walk := true;
  kill_events := kill_events + 1;
end;

rule "kill release"
  killed & kill_events < KILL_EVENTS_MAX
==>
begin
  killed := false;
  kill_events := kill_events + 1;
end;

-- A visit needs a cancel queue credit, modelled as room in the channel
rule "walker visit"
  walk & c2x_count < CHANNEL_DEPTH
==>
begin
  if gate.valid & killed & !gate.cancel_requested
     & (CANCEL_RULE_CHANGE = 0 | !gate.cancel_pending) then
    gate.cancel_requested := true;
    gate.cancel_pending := true;
    send_request(REQ_CANCEL, 1, 0, 0);
  else
    walk := false;
  end;
end;

-- GATE REPORT LANE

rule "gate report"
  x2g_count > 0
==>
var m: report_msg_t;
begin
  m := x2g[0];
  pop_report();
  if UNEXPECTED_IS_ERROR = 1 then
    assert report_expected(m) "report the entry does not expect";
  end;
  gate_report(m);
end;

-- EXCHANGE REQUEST PROCESSING

function request_choice_ok(choice: 0..2): boolean;
begin
  if c2x_count = 0 then return false; end;
  if choice = 2 then
    return c2x[0].kind = REQ_CANCEL & exchange_open & x2g_room() >= 2;
  end;
  if x2g_room() = 0 then return false; end;
  if c2x[0].kind = REQ_NEW then return true; end;
  return exchange_open | choice = 1;
end;

-- Choice 0 accepts, 1 rejects, 2 acks a cancel ahead of its cancel ack
ruleset choice: 0..2 do
  rule "exchange request"
    request_choice_ok(choice)
  ==>
  var m: request_msg_t;
  begin
    m := c2x[0];
    pop_request();
    switch m.kind
    case REQ_NEW:
      if choice = 0 & !exchange_open & !(KEY_REUSE = 2 & exchange_key_used) then
        exchange_open := true;
        exchange_terms := m.terms;
        send_report(REP_ACK, REQ_NEW, 1, 0, 0);
      else
        send_report(REP_REJECT, REQ_NEW, 1, 0, 0);
      end;
      if KEY_REUSE = 2 then exchange_key_used := true; end;

    case REQ_CANCEL:
      if choice = 1 then
        send_report(REP_REJECT, REQ_CANCEL, 1, 0, 0);
      else
        if choice = 2 then
          send_report(REP_ACK, REQ_CANCEL, 1, 0, 0);
        end;
        exchange_close();
        send_report(REP_CANCEL_ACK, REQ_CANCEL, 1, 0, 0);
      end;

    case REQ_REPLACE:
      if !exchange_open then
        send_report(REP_REJECT, REQ_REPLACE, m.terms.price, 0, 0);
      elsif choice = 1 then
        send_report(REP_REJECT, REQ_REPLACE, exchange_terms.price, exchange_terms.leaves, 0);
      else
        exchange_terms.price := m.terms.price;
        exchange_terms.leaves := replaced_leaves(m);
        send_report(REP_ACK, REQ_REPLACE, exchange_terms.price, exchange_terms.leaves, 0);
        if exchange_terms.leaves = 0 then exchange_close(); end;
      end;
    end;
  end;
end;

-- EXCHANGE EVENTS ON THE WORKING ORDER

ruleset f: fill_t do
  rule "exchange fill"
    exchange_open & f <= exchange_terms.leaves & x2g_room() >= 1
  ==>
  begin
    exchange_fill(f);
  end;
end;

rule "exchange unsolicited cancel"
  exchange_open & x2g_room() >= 1
==>
begin
  exchange_close();
  send_report(REP_UNSOLICITED, REQ_NEW, 1, 0, 0);
end;

-- A fresh key once everything about the old one has drained
rule "next order"
  quiescent() & !gate.valid & !exchange_open & (key_used | kill_events > 0)
==>
begin
  key_used := false;
  exchange_key_used := false;
  killed := false;
  kill_events := 0;
  walk := false;
end;

-- PROPERTIES

invariant "quantity never under-reserved"
  reserved_quantity() >= exchange_quantity();

invariant "notional never under-reserved"
  reserved_notional() >= exchange_notional();

invariant "closed order leaves nothing reserved"
  (!exchange_open & quiescent()) -> (!gate.valid & reserved_quantity() = 0);

invariant "quiescent entry agrees with the exchange"
  (quiescent() & gate.valid) ->
    (exchange_open & gate.live = exchange_terms & gate.acknowledged
     & !gate.replace_pending & !gate.cancel_pending & !gate.cancel_requested);

-- The walker visit stays enabled until it marks, so with weak fairness the
-- killed order gets a cancel request whenever this holds.
invariant "killed live order is covered by a cancel"
  (killed & exchange_open) ->
    (request_in_flight(REQ_CANCEL)
     | (gate.valid & walk & !gate.cancel_requested
        & (CANCEL_RULE_CHANGE = 0 | !gate.cancel_pending))
     | (gate.valid & cancel_reject_in_flight()
        & (gate.cancel_requested | CANCEL_RULE_CHANGE = 1)));

cover "old terms filled out under a pending replace"
  gate.valid & gate.replace_pending & gate.live.leaves = 0;

cover "walker cancel behind a pending replace"
  gate.valid & gate.replace_pending & gate.cancel_requested;

cover "walker cancel answered by a reject"
  gate.valid & gate.cancel_requested & cancel_reject_in_flight();

cover "stale report for a closed entry"
  !gate.valid & x2g_count > 0 & !exchange_open;

liveness "channels drain"
  quiescent();
