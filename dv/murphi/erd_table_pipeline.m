const
  WAYS: 2;
  POSITION_WAYS: 1;
  KEYS: 3;
  INSTRUMENTS: 2;         -- keys 0 and 1 trade instrument 0, key 2 trades instrument 1
  QUANTITY_MAX: 2;
  PRICE_MAX: 2;
  NEW_PRICE_MAX: 1;
  LONG_LIMIT: 3;
  CREDIT_LIMIT: 4;
  EXECUTED_MAX: 5;        -- executed notional saturates here, just above the credit limit
  FILL_PRICE: 2;          -- above the order prices, so fills can push credit used over the limit
  HISTORY_DEPTH: 4;

  -- Event kinds drawn, 1 to draw
  DRAW_NEW: 1;
  DRAW_CANCEL: 1;
  DRAW_REPLACE: 1;
  DRAW_FILL: 1;
  DRAW_CANCEL_ACK: 1;
  DRAW_REPLACE_ACK: 1;
  DRAW_VISIT: 1;

  -- Variant switches, rewritten by model.mk for the variant runs
  LOOKUP_RULE: 0;         -- 1 the W+3 lookup samples the history before round W+2 is pushed
  FORWARD_RULE: 0;        -- 1 forwarding skips history writes that have landed
  SELECT_RULE: 0;         -- 1 cross-lane selects only on an equal key
  CHECKPOINT_RULE: 0;     -- 1 a rejected later order falls back to its own L0 pre-image
  REPLACE_RULE: 0;        -- 1 a replace after a fill of its order in one round uses the pre-fill N,
                          -- 2 its two sums are checked even when its change is not positive
  FILL_RULE: 0;           -- 1 a fill releases live terms and closes at zero live leaves
  DROP_RULE: 0;           -- 1 both writes to one way in a round are pushed and written

  ORDER_CHOICES: 1 + KEYS * QUANTITY_MAX * NEW_PRICE_MAX + KEYS + KEYS * QUANTITY_MAX * PRICE_MAX;
  REPORT_CHOICES: 1 + KEYS * 2 + KEYS + KEYS + 1;

type
  way_t: 0..WAYS - 1;
  position_way_t: 0..POSITION_WAYS - 1;
  key_t: 0..KEYS - 1;
  instrument_t: 0..INSTRUMENTS - 1;
  quantity_t: 0..QUANTITY_MAX;
  price_t: 1..PRICE_MAX;
  count_t: -16..16;       -- wide, so a faulty variant fails an assertion before a range check
  money_t: -64..64;
  history_index_t: 0..HISTORY_DEPTH - 1;
  history_age_t: 0..HISTORY_DEPTH;   -- HISTORY_DEPTH means no entry

  lane_t: enum { ORDER_LANE, REPORT_LANE };
  order_kind_t: enum { NO_ORDER, NEW_ORDER, CANCEL, REPLACE };
  report_kind_t: enum { NO_REPORT, FILL, CANCEL_ACK, REPLACE_ACK, VISIT };
  reason_t: enum { ACCEPT, DUPLICATE, UNKNOWN_ORDER, CANCEL_PENDING, REPLACE_PENDING,
                   ORDER_SET_FULL, POSITION_SET_FULL, LONG_LIMIT_BREACH, CREDIT_LIMIT_BREACH };

  -- TABLE ROWS

  -- Fields other than valid are undefined in a free way, and the requested
  -- terms are undefined unless a replace is pending.
  order_entry_t: record
    valid: boolean;
    key: key_t;
    instrument: instrument_t;
    price: price_t;       -- U, the multiplier being 1
    leaves: quantity_t;
    replace_pending: boolean;
    requested_price: price_t;
    requested_leaves: quantity_t;
    cancel_pending: boolean;
    cancel_requested: boolean;
  end;

  position_entry_t: record
    valid: boolean;
    instrument: instrument_t;
    net: count_t;
    open_buy: count_t;
  end;

  account_t: record
    open: money_t;
    executed: money_t;
  end;

  tables_t: record
    orders: array [way_t] of order_entry_t;
    positions: array [position_way_t] of position_entry_t;
    account: account_t;
  end;

  -- EVENTS

  order_t: record
    kind: order_kind_t;
    key: key_t;
    instrument: instrument_t;
    quantity: quantity_t;
    price: price_t;
  end;

  report_t: record
    kind: report_kind_t;
    key: key_t;
    full: boolean;        -- a full fill carries the live leaves, a partial fill one lot
    quantity: quantity_t;
  end;

  -- WRITES
  -- One lane's writes of one round, at most one way per table

  lane_writes_t: record
    order_valid: boolean;
    order_way: way_t;
    order_entry: order_entry_t;
    position_valid: boolean;
    position_way: position_way_t;
    position_entry: position_entry_t;
    account_valid: boolean;
    account: account_t;
    landed: boolean;
  end;

  round_writes_t: array [lane_t] of lane_writes_t;

  -- Index 0 is the youngest entry. Landed is kept only under FORWARD_RULE 1.
  order_history_t: array [history_index_t] of record
    valid: boolean;
    way: way_t;
    entry: order_entry_t;
    landed: boolean;
  end;

  position_history_t: array [history_index_t] of record
    valid: boolean;
    way: position_way_t;
    entry: position_entry_t;
    landed: boolean;
  end;

  account_history_t: array [history_index_t] of record
    valid: boolean;
    entry: account_t;
    landed: boolean;
  end;

var
  -- ARRAYS
  array_rows: tables_t;

  -- HISTORIES
  order_history: order_history_t;
  position_history: position_history_t;
  account_history: account_history_t;

  -- ROUND STAGES
  read_image: tables_t;   -- window at W+2, kept from the reads to the end of the round
  lookup_image: tables_t; -- window at W+3, rows read at W+2, history merged at the lookup
  loop_image: tables_t;   -- window at W+4, resolved at L0
  round_writes: round_writes_t;   -- final images of the last round: bypass, history push, array write
  decide: boolean;        -- the round has reached its decide stage
  report_first: boolean;  -- push order of the last round, kept only under DROP_RULE 1

  -- SERIAL MACHINE
  serial: tables_t;

-- EMPTY VALUES

procedure clear_order_entry(var e: order_entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_position_entry(var e: position_entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_tables(var t: tables_t);
begin
  for w: way_t do
    clear_order_entry(t.orders[w]);
  end;
  for w: position_way_t do
    clear_position_entry(t.positions[w]);
  end;
  t.account.open := 0;
  t.account.executed := 0;
end;

procedure clear_lane_writes(var l: lane_writes_t);
begin
  undefine l;
  l.order_valid := false;
  l.position_valid := false;
  l.account_valid := false;
end;

-- ARITHMETIC

function max_of(a: money_t; b: money_t): money_t;
begin
  if a > b then return a; end;
  return b;
end;

function min_of(a: money_t; b: money_t): money_t;
begin
  if a < b then return a; end;
  return b;
end;

function saturate_executed(x: money_t): money_t;
begin
  if x > EXECUTED_MAX then return EXECUTED_MAX; end;
  return x;
end;

-- Reserved quantity Q and notional R of a valid entry
function reserved_quantity(e: order_entry_t): count_t;
begin
  if !e.valid then return 0; end;
  if e.replace_pending then return max_of(e.leaves, e.requested_leaves); end;
  return e.leaves;
end;

function reserved_notional(e: order_entry_t): money_t;
begin
  if !e.valid then return 0; end;
  if e.replace_pending then
    return max_of(e.leaves * e.price, e.requested_leaves * e.requested_price);
  end;
  return e.leaves * e.price;
end;

-- LOOKUPS IN ONE SET

-- WAYS means no match
function find_order(t: tables_t; k: key_t): 0..WAYS;
begin
  for w: way_t do
    if t.orders[w].valid then
      if t.orders[w].key = k then return w; end;
    end;
  end;
  return WAYS;
end;

function free_order_way(t: tables_t): 0..WAYS;
begin
  for w: way_t do
    if !t.orders[w].valid then return w; end;
  end;
  return WAYS;
end;

function find_position(t: tables_t; i: instrument_t): 0..POSITION_WAYS;
begin
  for w: position_way_t do
    if t.positions[w].valid then
      if t.positions[w].instrument = i then return w; end;
    end;
  end;
  return POSITION_WAYS;
end;

function free_position_way(t: tables_t): 0..POSITION_WAYS;
begin
  for w: position_way_t do
    if !t.positions[w].valid then return w; end;
  end;
  return POSITION_WAYS;
end;

-- A position entry is freed when net and open buy are both zero
procedure move_position(var t: tables_t; i: instrument_t; net_change: count_t; open_change: count_t);
var w: 0..POSITION_WAYS;
begin
  w := find_position(t, i);
  assert w < POSITION_WAYS "open order without a position entry";
  t.positions[w].net := t.positions[w].net + net_change;
  t.positions[w].open_buy := t.positions[w].open_buy + open_change;
  if t.positions[w].net = 0 & t.positions[w].open_buy = 0 then
    clear_position_entry(t.positions[w]);
  end;
end;

-- ORDER RULES OF THE SPECIFICATION

function order_reason(t: tables_t; o: order_t): reason_t;
var w: 0..WAYS;
var p: 0..POSITION_WAYS;
var net: count_t;
var open_buy: count_t;
var quantity_change: count_t;
var notional_change: money_t;
var e: order_entry_t;
begin
  w := find_order(t, o.key);
  switch o.kind
  case NEW_ORDER:
    if w < WAYS then return DUPLICATE; end;
    if free_order_way(t) = WAYS then return ORDER_SET_FULL; end;
    p := find_position(t, o.instrument);
    if p = POSITION_WAYS & free_position_way(t) = POSITION_WAYS then return POSITION_SET_FULL; end;
    net := 0;
    open_buy := 0;
    if p < POSITION_WAYS then
      net := t.positions[p].net;
      open_buy := t.positions[p].open_buy;
    end;
    if net + open_buy + o.quantity > LONG_LIMIT then return LONG_LIMIT_BREACH; end;
    if t.account.open + t.account.executed + o.quantity * o.price > CREDIT_LIMIT then
      return CREDIT_LIMIT_BREACH;
    end;
    return ACCEPT;
  case CANCEL:
    if w = WAYS then return UNKNOWN_ORDER; end;
    if t.orders[w].cancel_pending then return CANCEL_PENDING; end;
    return ACCEPT;
  case REPLACE:
    if w = WAYS then return UNKNOWN_ORDER; end;
    e := t.orders[w];
    if e.cancel_pending then return CANCEL_PENDING; end;
    if e.replace_pending then return REPLACE_PENDING; end;
    p := find_position(t, e.instrument);
    quantity_change := max_of(e.leaves, o.quantity) - e.leaves;
    notional_change := max_of(e.leaves * e.price, o.quantity * o.price) - e.leaves * e.price;
    if quantity_change > 0 then
      if t.positions[p].net + t.positions[p].open_buy + quantity_change > LONG_LIMIT then
        return LONG_LIMIT_BREACH;
      end;
    end;
    if notional_change > 0 then
      if t.account.open + t.account.executed + notional_change > CREDIT_LIMIT then
        return CREDIT_LIMIT_BREACH;
      end;
    end;
    return ACCEPT;
  else
    return ACCEPT;
  end;
end;

-- The image an order leaves if it is accepted. An order rejected before its
-- entry or way is known leaves the tables as they are.
procedure accept_order(var t: tables_t; o: order_t);
var w: 0..WAYS;
var p: 0..POSITION_WAYS;
var q_before: count_t;
var r_before: money_t;
begin
  w := find_order(t, o.key);
  switch o.kind
  case NEW_ORDER:
    if w < WAYS | free_order_way(t) = WAYS then return; end;
    p := find_position(t, o.instrument);
    if p = POSITION_WAYS & free_position_way(t) = POSITION_WAYS then return; end;
    w := free_order_way(t);
    t.orders[w].valid := true;
    t.orders[w].key := o.key;
    t.orders[w].instrument := o.instrument;
    t.orders[w].price := o.price;
    t.orders[w].leaves := o.quantity;
    t.orders[w].replace_pending := false;
    t.orders[w].cancel_pending := false;
    t.orders[w].cancel_requested := false;
    if p = POSITION_WAYS then
      p := free_position_way(t);
      t.positions[p].valid := true;
      t.positions[p].instrument := o.instrument;
      t.positions[p].net := 0;
      t.positions[p].open_buy := 0;
    end;
    t.positions[p].open_buy := t.positions[p].open_buy + o.quantity;
    t.account.open := t.account.open + o.quantity * o.price;
  case CANCEL:
    if w = WAYS then return; end;
    t.orders[w].cancel_pending := true;
  case REPLACE:
    if w = WAYS then return; end;
    if t.orders[w].cancel_pending | t.orders[w].replace_pending then return; end;
    q_before := reserved_quantity(t.orders[w]);
    r_before := reserved_notional(t.orders[w]);
    t.orders[w].replace_pending := true;
    t.orders[w].requested_price := o.price;
    t.orders[w].requested_leaves := o.quantity;
    move_position(t, t.orders[w].instrument, 0, reserved_quantity(t.orders[w]) - q_before);
    t.account.open := t.account.open + reserved_notional(t.orders[w]) - r_before;
  else
  end;
end;

-- REPORT RULES OF THE SPECIFICATION

-- A walker visit marks the first entry with no cancel out. A report that
-- matches no entry changes nothing. The exchange acks a replace with the
-- requested price and never more than the live leaves, so fills under a
-- pending replace cannot grow the position without bound.
procedure apply_report(var t: tables_t; r: report_t; live_release: boolean);
var w: 0..WAYS;
var e: order_entry_t;
var instrument: instrument_t;
var q_before: count_t;
var r_before: money_t;
var filled: count_t;
var net_change: count_t;
var quantity_change: count_t;
var notional_change: money_t;
begin
  if r.kind = NO_REPORT then return; end;

  if r.kind = VISIT then
    for v: way_t do
      if t.orders[v].valid then
        if !t.orders[v].cancel_pending & !t.orders[v].cancel_requested then
          t.orders[v].cancel_requested := true;
          return;
        end;
      end;
    end;
    return;
  end;

  w := find_order(t, r.key);
  if w = WAYS then return; end;
  e := t.orders[w];
  instrument := e.instrument;
  q_before := reserved_quantity(e);
  r_before := reserved_notional(e);
  net_change := 0;

  switch r.kind
  case FILL:
    filled := min_of(r.quantity, e.leaves);
    net_change := r.quantity;
    t.account.executed := saturate_executed(t.account.executed + r.quantity * FILL_PRICE);
    if live_release then
      quantity_change := -filled;
      notional_change := -filled * e.price;
      e.leaves := e.leaves - filled;
      if e.leaves = 0 then clear_order_entry(e); end;
    else
      e.leaves := e.leaves - filled;
      if e.leaves = 0 & !e.replace_pending then clear_order_entry(e); end;
      quantity_change := reserved_quantity(e) - q_before;
      notional_change := reserved_notional(e) - r_before;
    end;
  case CANCEL_ACK:
    clear_order_entry(e);
    quantity_change := -q_before;
    notional_change := -r_before;
  case REPLACE_ACK:
    if e.replace_pending then
      e.price := e.requested_price;
      e.leaves := min_of(e.requested_leaves, e.leaves);
      e.replace_pending := false;
      undefine e.requested_price;
      undefine e.requested_leaves;
      if e.leaves = 0 then clear_order_entry(e); end;
    end;
    quantity_change := reserved_quantity(e) - q_before;
    notional_change := reserved_notional(e) - r_before;
  else
  end;

  t.orders[w] := e;
  move_position(t, instrument, net_change, quantity_change);
  t.account.open := t.account.open + notional_change;
end;

-- SERIAL MACHINE

procedure serial_step(var t: tables_t; o: order_t; r: report_t; order_first: boolean;
                      var reason: reason_t);
begin
  if order_first then
    reason := order_reason(t, o);
    if reason = ACCEPT then accept_order(t, o); end;
    apply_report(t, r, false);
  else
    apply_report(t, r, false);
    reason := order_reason(t, o);
    if reason = ACCEPT then accept_order(t, o); end;
  end;
end;

-- CROSS-LANE SELECTS

-- Keys 0 and 1 trade instrument 0 and key 2 trades instrument 1. Orders
-- and reports carry their instrument, so the position key of an event is
-- known from its record.
function key_instrument(k: key_t): instrument_t;
begin
  if k = KEYS - 1 then return 1; end;
  return 0;
end;

-- The later event's pre-image of every index it shares with the earlier
-- event is the earlier event's post-image. With one set per table every
-- index is shared. SELECT_RULE 1 forwards a table only on an equal key.
procedure cross_select(var later: tables_t; l0: tables_t; earlier_post: tables_t;
                       o: order_t; r: report_t);
begin
  later := earlier_post;
  if SELECT_RULE = 1 then
    later := l0;
    later.account := earlier_post.account;
    if r.kind != NO_REPORT & r.kind != VISIT & o.kind != NO_ORDER then
      if r.key = o.key then
        later.orders := earlier_post.orders;
      end;
    end;
    if r.kind != NO_REPORT & r.kind != VISIT & o.kind != NO_ORDER then
      if key_instrument(r.key) = key_instrument(o.key) then
        later.positions := earlier_post.positions;
      end;
    end;
  end;
end;

-- SAME-ORDER FILL THEN REPLACE

-- The replace's changes are max(-fU, N_new - N) in notional and
-- max(-f, q_new - leaves) in quantity against the L0 entry, each checked as
-- two sums, so no carry-propagate add of the release precedes the compare.
-- The checks apply only when the change against the post-fill entry is
-- positive.
function fill_then_replace(l0: tables_t; o: order_t; r: report_t; order_first: boolean): boolean;
var w: 0..WAYS;
begin
  if order_first | o.kind != REPLACE | r.kind != FILL then return false; end;
  if o.key != r.key then return false; end;
  w := find_order(l0, o.key);
  if w = WAYS then return false; end;
  if l0.orders[w].cancel_pending | l0.orders[w].replace_pending then return false; end;
  return r.quantity < l0.orders[w].leaves;
end;

procedure replace_after_fill(l0: tables_t; later: tables_t; o: order_t; r: report_t;
                             var reason: reason_t; var image: tables_t);
var w: 0..WAYS;
var p: 0..POSITION_WAYS;
var e: order_entry_t;
var unit: money_t;
var release: money_t;
var notional: money_t;
var requested: money_t;
var used: money_t;
var worst: count_t;
begin
  w := find_order(l0, o.key);
  e := l0.orders[w];
  p := find_position(l0, e.instrument);
  unit := e.price;
  release := r.quantity * unit;
  notional := e.leaves * unit;
  requested := o.quantity * o.price;
  used := l0.account.open + saturate_executed(l0.account.executed + r.quantity * FILL_PRICE);
  worst := l0.positions[p].net + r.quantity + l0.positions[p].open_buy;

  reason := ACCEPT;
  image := later;
  accept_order(image, o);

  if REPLACE_RULE != 1 then
    if o.quantity > e.leaves - r.quantity | REPLACE_RULE = 2 then
      if worst - r.quantity > LONG_LIMIT | worst + o.quantity - e.leaves > LONG_LIMIT then
        reason := LONG_LIMIT_BREACH;
      end;
    end;
    if reason = ACCEPT & (requested > notional - release | REPLACE_RULE = 2) then
      if used - release > CREDIT_LIMIT | used + requested - notional > CREDIT_LIMIT then
        reason := CREDIT_LIMIT_BREACH;
      end;
    end;
    image.positions[p].open_buy := l0.positions[p].open_buy
                                   + max_of(-r.quantity, o.quantity - e.leaves);
    image.account.open := l0.account.open + max_of(-release, requested - notional);
  else
    if o.quantity > e.leaves then
      if worst - r.quantity + o.quantity - e.leaves > LONG_LIMIT then
        reason := LONG_LIMIT_BREACH;
      end;
    end;
    if reason = ACCEPT & requested > notional then
      if used - release + requested - notional > CREDIT_LIMIT then
        reason := CREDIT_LIMIT_BREACH;
      end;
    end;
    image.positions[p].open_buy := l0.positions[p].open_buy - r.quantity
                                   + max_of(0, o.quantity - e.leaves);
    image.account.open := l0.account.open - release + max_of(0, requested - notional);
  end;
end;

-- WRITES OF ONE LANE

-- Ways where the event changes its pre-image are written with the image
-- the decision selects.
procedure collect_writes(var l: lane_writes_t; before: tables_t; after: tables_t; image: tables_t);
begin
  clear_lane_writes(l);
  for w: way_t do
    if !(before.orders[w] = after.orders[w]) then
      assert !l.order_valid "one event writes two ways of the open-order set";
      l.order_valid := true;
      l.order_way := w;
      l.order_entry := image.orders[w];
    end;
  end;
  for w: position_way_t do
    if !(before.positions[w] = after.positions[w]) then
      assert !l.position_valid "one event writes two ways of the position set";
      l.position_valid := true;
      l.position_way := w;
      l.position_entry := image.positions[w];
    end;
  end;
  if !(before.account = after.account) then
    l.account_valid := true;
    l.account := image.account;
  end;
  l.landed := false;
end;

-- Where both events write one way, only the later event's image is kept
procedure drop_earlier(var earlier: lane_writes_t; later: lane_writes_t);
begin
  if DROP_RULE = 1 then return; end;
  if earlier.order_valid & later.order_valid then
    if earlier.order_way = later.order_way then
      earlier.order_valid := false;
      undefine earlier.order_way;
      undefine earlier.order_entry;
    end;
  end;
  if earlier.position_valid & later.position_valid then
    if earlier.position_way = later.position_way then
      earlier.position_valid := false;
      undefine earlier.position_way;
      undefine earlier.position_entry;
    end;
  end;
  if earlier.account_valid & later.account_valid then
    earlier.account_valid := false;
    undefine earlier.account;
  end;
end;

procedure overlay(var t: tables_t; l: lane_writes_t);
begin
  if l.order_valid then t.orders[l.order_way] := l.order_entry; end;
  if l.position_valid then t.positions[l.position_way] := l.position_entry; end;
  if l.account_valid then t.account := l.account; end;
end;

-- ROUND W+4, L0 TO L3

-- The report lane goes first when both events of the round are present
-- and the report arrived first or in the same cycle.
procedure run_round(o: order_t; r: report_t; order_first: boolean);
var l0: tables_t;
var earlier_post: tables_t;
var later_pre: tables_t;
var accepted: tables_t;
var checkpoint: tables_t;
var image: tables_t;
var on_accept_pre: tables_t;
var on_accept: tables_t;
var on_reject_pre: tables_t;
var on_reject: tables_t;
var final: tables_t;
var reason: reason_t;
var serial_reason: reason_t;
begin
  serial_step(serial, o, r, order_first, serial_reason);

  l0 := loop_image;
  if order_first then
    -- Order first, report effects for both outcomes
    reason := order_reason(l0, o);
    accepted := l0;
    accept_order(accepted, o);
    image := l0;
    if reason = ACCEPT then image := accepted; end;
    collect_writes(round_writes[ORDER_LANE], l0, accepted, image);

    cross_select(on_accept_pre, l0, accepted, o, r);
    on_accept := on_accept_pre;
    apply_report(on_accept, r, FILL_RULE = 1);
    cross_select(on_reject_pre, l0, l0, o, r);
    on_reject := on_reject_pre;
    apply_report(on_reject, r, FILL_RULE = 1);
    if reason = ACCEPT then
      collect_writes(round_writes[REPORT_LANE], on_accept_pre, on_accept, on_accept);
    else
      collect_writes(round_writes[REPORT_LANE], on_reject_pre, on_reject, on_reject);
    end;
    drop_earlier(round_writes[ORDER_LANE], round_writes[REPORT_LANE]);

    final := l0;
    overlay(final, round_writes[ORDER_LANE]);
    overlay(final, round_writes[REPORT_LANE]);
  else
    -- Report first, the order's checkpoint carries the report's change
    earlier_post := l0;
    apply_report(earlier_post, r, FILL_RULE = 1);
    collect_writes(round_writes[REPORT_LANE], l0, earlier_post, earlier_post);

    cross_select(later_pre, l0, earlier_post, o, r);
    if fill_then_replace(l0, o, r, order_first) then
      replace_after_fill(l0, later_pre, o, r, reason, accepted);
    else
      reason := order_reason(later_pre, o);
      accepted := later_pre;
      accept_order(accepted, o);
    end;
    checkpoint := later_pre;
    if CHECKPOINT_RULE = 1 then checkpoint := l0; end;
    image := checkpoint;
    if reason = ACCEPT then image := accepted; end;
    collect_writes(round_writes[ORDER_LANE], later_pre, accepted, image);
    drop_earlier(round_writes[REPORT_LANE], round_writes[ORDER_LANE]);

    final := l0;
    overlay(final, round_writes[REPORT_LANE]);
    overlay(final, round_writes[ORDER_LANE]);
  end;

  if o.kind != NO_ORDER then
    assert reason = serial_reason "verdict differs from the serial machine";
  end;
  assert final = serial "round images differ from the serial machine";
  if DROP_RULE = 1 then
    report_first := !order_first;
  end;
end;

-- HISTORY

function youngest_order(w: way_t; skip_landed: boolean): history_age_t;
begin
  for i: history_index_t do
    if order_history[i].valid & !isundefined(order_history[i].way) then
      if order_history[i].way = w & !(skip_landed & order_history[i].landed) then
        return i;
      end;
    end;
  end;
  return HISTORY_DEPTH;
end;

function youngest_position(w: position_way_t; skip_landed: boolean): history_age_t;
begin
  for i: history_index_t do
    if position_history[i].valid & !isundefined(position_history[i].way) then
      if position_history[i].way = w & !(skip_landed & position_history[i].landed) then
        return i;
      end;
    end;
  end;
  return HISTORY_DEPTH;
end;

function youngest_account(skip_landed: boolean): history_age_t;
begin
  for i: history_index_t do
    if account_history[i].valid & !isundefined(account_history[i].entry.open) then
      if !(skip_landed & account_history[i].landed) then
        return i;
      end;
    end;
  end;
  return HISTORY_DEPTH;
end;

-- An entry behind a younger write to its way can never be selected again
-- unless landed writes are skipped, so its contents leave the state.
procedure push_history(l: lane_writes_t);
begin
  if l.order_valid then
    for i: history_index_t do
      if i > 0 then order_history[HISTORY_DEPTH - i] := order_history[HISTORY_DEPTH - i - 1]; end;
    end;
    undefine order_history[0];
    order_history[0].valid := true;
    order_history[0].way := l.order_way;
    order_history[0].entry := l.order_entry;
    if FORWARD_RULE = 1 then
      order_history[0].landed := false;
    else
      for i: history_index_t do
        if i > 0 & order_history[i].valid & !isundefined(order_history[i].way) then
          if order_history[i].way = l.order_way then undefine order_history[i].way; undefine order_history[i].entry; end;
        end;
      end;
    end;
  end;

  if l.position_valid then
    for i: history_index_t do
      if i > 0 then position_history[HISTORY_DEPTH - i] := position_history[HISTORY_DEPTH - i - 1]; end;
    end;
    undefine position_history[0];
    position_history[0].valid := true;
    position_history[0].way := l.position_way;
    position_history[0].entry := l.position_entry;
    if FORWARD_RULE = 1 then
      position_history[0].landed := false;
    else
      for i: history_index_t do
        if i > 0 & position_history[i].valid & !isundefined(position_history[i].way) then
          if position_history[i].way = l.position_way then undefine position_history[i].way; undefine position_history[i].entry; end;
        end;
      end;
    end;
  end;

  if l.account_valid then
    for i: history_index_t do
      if i > 0 then account_history[HISTORY_DEPTH - i] := account_history[HISTORY_DEPTH - i - 1]; end;
    end;
    undefine account_history[0];
    account_history[0].valid := true;
    account_history[0].entry := l.account;
    if FORWARD_RULE = 1 then
      account_history[0].landed := false;
    else
      for i: history_index_t do
        if i > 0 & account_history[i].valid then undefine account_history[i].entry; end;
      end;
    end;
  end;
end;

-- Taken per way over the rows read at W+2
procedure lookup(var t: tables_t);
var i: history_age_t;
begin
  for w: way_t do
    i := youngest_order(w, FORWARD_RULE = 1);
    if i < HISTORY_DEPTH then t.orders[w] := order_history[i].entry; end;
  end;
  for w: position_way_t do
    i := youngest_position(w, FORWARD_RULE = 1);
    if i < HISTORY_DEPTH then t.positions[w] := position_history[i].entry; end;
  end;
  i := youngest_account(FORWARD_RULE = 1);
  if i < HISTORY_DEPTH then t.account := account_history[i].entry; end;
end;

-- ARRAY WRITE AT W+5

procedure array_write(lane: lane_t);
var i: history_age_t;
begin
  if round_writes[lane].order_valid then
    array_rows.orders[round_writes[lane].order_way] := round_writes[lane].order_entry;
    if FORWARD_RULE = 1 then
      i := youngest_order(round_writes[lane].order_way, false);
      order_history[i].landed := true;
    end;
  end;
  if round_writes[lane].position_valid then
    array_rows.positions[round_writes[lane].position_way] := round_writes[lane].position_entry;
    if FORWARD_RULE = 1 then
      i := youngest_position(round_writes[lane].position_way, false);
      position_history[i].landed := true;
    end;
  end;
  if round_writes[lane].account_valid then
    array_rows.account := round_writes[lane].account;
    if FORWARD_RULE = 1 then
      i := youngest_account(false);
      account_history[i].landed := true;
    end;
  end;
  round_writes[lane].landed := true;
end;

-- STIMULUS

-- An event is drawn when its round reaches L3, because with one set per
-- table nothing the pipeline does before then depends on it.
procedure decode_order(c: 0..ORDER_CHOICES - 1; var o: order_t);
var x: 0..ORDER_CHOICES;
begin
  o.kind := NO_ORDER;
  o.key := 0;
  o.instrument := 0;
  o.quantity := 1;
  o.price := 1;
  x := c;
  if x = 0 then return; end;
  x := x - 1;
  if x < KEYS * QUANTITY_MAX * NEW_PRICE_MAX then
    o.kind := NEW_ORDER;
    o.key := x % KEYS;
    o.instrument := key_instrument(o.key);
    x := x / KEYS;
    o.quantity := 1 + x % QUANTITY_MAX;
    o.price := 1 + x / QUANTITY_MAX;
    return;
  end;
  x := x - KEYS * QUANTITY_MAX * NEW_PRICE_MAX;
  if x < KEYS then
    o.kind := CANCEL;
    o.key := x;
    return;
  end;
  x := x - KEYS;
  o.kind := REPLACE;
  o.key := x % KEYS;
  x := x / KEYS;
  o.quantity := 1 + x % QUANTITY_MAX;
  o.price := 1 + x / QUANTITY_MAX;
end;

procedure decode_report(c: 0..REPORT_CHOICES - 1; var r: report_t);
var x: 0..REPORT_CHOICES;
begin
  r.kind := NO_REPORT;
  r.key := 0;
  r.full := false;
  r.quantity := 1;
  x := c;
  if x = 0 then return; end;
  x := x - 1;
  if x < KEYS * 2 then
    r.kind := FILL;
    r.key := x % KEYS;
    r.full := x >= KEYS;
    return;
  end;
  x := x - KEYS * 2;
  if x < KEYS then
    r.kind := CANCEL_ACK;
    r.key := x;
    return;
  end;
  x := x - KEYS;
  if x < KEYS then
    r.kind := REPLACE_ACK;
    r.key := x;
    return;
  end;
  r.kind := VISIT;
end;

function drawn(oc: 0..ORDER_CHOICES - 1; rc: 0..REPORT_CHOICES - 1; order_first: boolean): boolean;
var o: order_t;
var r: report_t;
begin
  if order_first & (oc = 0 | rc = 0) then return false; end;
  decode_order(oc, o);
  decode_report(rc, r);
  switch o.kind
  case NEW_ORDER: if DRAW_NEW = 0 then return false; end;
  case CANCEL: if DRAW_CANCEL = 0 then return false; end;
  case REPLACE: if DRAW_REPLACE = 0 then return false; end;
  else
  end;
  switch r.kind
  case FILL: if DRAW_FILL = 0 then return false; end;
  case CANCEL_ACK: if DRAW_CANCEL_ACK = 0 then return false; end;
  case REPLACE_ACK: if DRAW_REPLACE_ACK = 0 then return false; end;
  case VISIT: if DRAW_VISIT = 0 then return false; end;
  else
  end;
  return true;
end;

-- The exchange never fills more than the live leaves, so a full fill
-- carries the live leaves of the entry as the report finds it, and an entry
-- with no live leaves gets no fill.
procedure size_fill(var r: report_t; o: order_t; order_first: boolean);
var t: tables_t;
var w: 0..WAYS;
begin
  if r.kind != FILL then return; end;
  t := serial;
  if order_first then
    if order_reason(t, o) = ACCEPT then accept_order(t, o); end;
  end;
  w := find_order(t, r.key);
  if w = WAYS then return; end;
  if t.orders[w].leaves = 0 then
    r.kind := NO_REPORT;
  elsif r.full then
    r.quantity := t.orders[w].leaves;
  end;
end;

function drained(): boolean;
begin
  for l: lane_t do
    if !round_writes[l].landed then
      if round_writes[l].order_valid | round_writes[l].position_valid
         | round_writes[l].account_valid then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Youngest copy of every row: the last round before its push, then the
-- history, then the array
function rows_hold_serial(pushed: boolean): boolean;
var t: tables_t;
var i: history_age_t;
begin
  t := array_rows;
  for w: way_t do
    i := youngest_order(w, false);
    if i < HISTORY_DEPTH then t.orders[w] := order_history[i].entry; end;
  end;
  for w: position_way_t do
    i := youngest_position(w, false);
    if i < HISTORY_DEPTH then t.positions[w] := position_history[i].entry; end;
  end;
  i := youngest_account(false);
  if i < HISTORY_DEPTH then t.account := account_history[i].entry; end;
  if !pushed then
    if DROP_RULE = 1 & report_first then
      overlay(t, round_writes[REPORT_LANE]);
      overlay(t, round_writes[ORDER_LANE]);
    else
      overlay(t, round_writes[ORDER_LANE]);
      overlay(t, round_writes[REPORT_LANE]);
    end;
  end;
  return t = serial;
end;

-- START

startstate "empty tables"
begin
  clear_tables(array_rows);
  clear_tables(serial);
  undefine read_image;
  clear_tables(lookup_image);
  decide := false;
  clear_tables(loop_image);
  for i: history_index_t do
    undefine order_history[i];
    order_history[i].valid := false;
    undefine position_history[i];
    position_history[i].valid := false;
    undefine account_history[i];
    account_history[i].valid := false;
  end;
  for l: lane_t do
    clear_lane_writes(round_writes[l]);
    round_writes[l].landed := true;
  end;
  undefine report_first;
  if DROP_RULE = 1 then
    report_first := false;
  end;
end;

-- ONE ROUND
-- Phases 0 to 3 up to the decide run in order in one rule, because nothing
-- in them is drawn. The events of the round are drawn at L3, the second
-- rule.

rule "phases 0 to 3: push, L0 resolve, reads, lookup, writes"
  !decide
==>
begin
  -- Phase 0: history push, L0 resolve, order lane read
  if LOOKUP_RULE = 1 then
    lookup(lookup_image);
  end;
  if DROP_RULE = 1 & report_first then
    push_history(round_writes[REPORT_LANE]);
    push_history(round_writes[ORDER_LANE]);
    overlay(loop_image, round_writes[REPORT_LANE]);
    overlay(loop_image, round_writes[ORDER_LANE]);
  else
    push_history(round_writes[ORDER_LANE]);
    push_history(round_writes[REPORT_LANE]);
    overlay(loop_image, round_writes[ORDER_LANE]);
    overlay(loop_image, round_writes[REPORT_LANE]);
  end;
  assert loop_image = serial "L0 pre-image differs from the serial machine";
  read_image := array_rows;

  -- Phase 1: report lane read, W+3 lookup
  assert read_image = array_rows "the two lanes read different rows";
  if LOOKUP_RULE = 0 then
    lookup(lookup_image);
  end;

  -- Phase 2: order lane write
  array_write(ORDER_LANE);

  -- Phase 3: report lane write
  array_write(REPORT_LANE);
  decide := true;
end;

ruleset order_choice: 0..ORDER_CHOICES - 1; report_choice: 0..REPORT_CHOICES - 1;
        order_first: boolean do
  rule "phase 3: L3 decide"
    decide & drawn(order_choice, report_choice, order_first)
  ==>
  var o: order_t;
  var r: report_t;
  begin
    decode_order(order_choice, o);
    decode_report(report_choice, r);
    size_fill(r, o, order_first);
    run_round(o, r, order_first);

    loop_image := lookup_image;
    lookup_image := read_image;
    undefine read_image;
    decide := false;
  end;
end;

-- PROPERTIES

invariant "array, history and bypass hold the serial state"
  rows_hold_serial(decide);

invariant "drained array holds the serial state"
  drained() -> array_rows = serial;
