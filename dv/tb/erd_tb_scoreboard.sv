module erd_tb_scoreboard
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         m_egress_tvalid,
    input logic                         m_egress_tready,
    input logic [       BEAT_WIDTH-1:0] m_egress_tdata,
    input logic                         m_egress_tlast,
    input logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,

    input logic                           verdict_valid,
    input logic                           verdict_accept,
    input logic [       REASON_WIDTH-1:0] verdict_reason,
    input logic [SESSION_FIELD_WIDTH-1:0] verdict_session,
    input logic [         COID_WIDTH-1:0] verdict_client_order_id,
    input logic [     SEQUENCE_WIDTH-1:0] verdict_sequence,

    input logic                  m_audit_tvalid,
    input logic                  m_audit_tready,
    input logic [BEAT_WIDTH-1:0] m_audit_tdata,
    input logic                  m_audit_tlast,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic [TOD_WIDTH-1:0] tod_ns
);
  import erd_tb_pkg::*;

  typedef bit [SESSION_FIELD_WIDTH+COID_WIDTH-1:0] cancel_key_t;

  // EGRESS RECORD ASSEMBLY
  bit egress_mid;
  logic [BEAT_WIDTH-1:0] egress_beat0;
  logic [EGRESS_USER_WIDTH-1:0] egress_user0;
  bit egress_hold;  // previous cycle had tvalid high without tready
  logic [BEAT_WIDTH+EGRESS_USER_WIDTH:0] egress_held;
  longint unsigned next_cancel_sequence;
  cancel_key_t egress_cancel_key[int unsigned];  // by gate cancel sequence number

  // AUDIT RECORD ASSEMBLY
  localparam int unsigned AUDIT_BITS = 2 * BEAT_WIDTH;
  bit audit_mid;
  logic [BEAT_WIDTH-1:0] audit_beat0;
  bit audit_hold;
  logic [BEAT_WIDTH:0] audit_held;
  bit audit_backpressured;  // any cycle with tvalid high and tready low since reset
  bit cancel_gap_since_record;  // a gate cancel record with gap set came after the last record
  cancel_key_t audit_cancel_key[int unsigned];
  logic [AUDIT_BITS:0] audit_waiting[$];  // {backpressured, record} held while an outcome is open

  // TIME OF DAY BY CYCLE
  // A gate cancel's audit record carries the tod of its visit's slot, which is found again here.
  localparam longint unsigned TOD_LOG_CYCLES = 16384;
  logic [TOD_WIDTH-1:0] tod_log[longint unsigned];

  int unsigned gate_cancel_sets[$];  // set index of every gate cancel, in egress order

  // WAY ORDER WITHIN A SET
  // A lower or equal way of the set of the previous gate cancel is allowed only after something
  // that may give the entry a new chance: a kill or a lap granted by a cancel reject, a state-table
  // command, or a client cancel of that set.
  localparam longint unsigned WAY_ORDER_SLACK = 64;  // cycles before the previous gate cancel
  bit cancel_place_known;
  int unsigned cancel_last_set;
  int unsigned cancel_last_way;
  longint unsigned cancel_last_cycle;
  longint unsigned client_cancel_cycle[int unsigned];  // by set, last client cancel on egress
  // AXI4-LITE HANDSHAKE STATE
  bit axil_aw_busy;  // address taken, b handshake not yet seen
  bit axil_w_busy;
  bit axil_ar_busy;
  bit axil_after_b;
  bit axil_b_hold;  // bvalid without bready in the previous cycle
  bit axil_r_hold;
  logic [1:0] axil_b_held;
  logic [33:0] axil_r_held;

  order_beat0_t order_heads[int unsigned];  // by order sequence number, for messages
  logic [REASON_WIDTH:0] verdict_log[int unsigned];  // {accept, reason} by sequence, for tests

  function automatic void clear_on_reset();
    egress_mid = 1'b0;
    egress_hold = 1'b0;
    audit_mid = 1'b0;
    audit_hold = 1'b0;
    audit_backpressured = 1'b0;
    cancel_gap_since_record = 1'b0;
    next_cancel_sequence = 0;
    egress_cancel_key.delete();
    audit_cancel_key.delete();
    audit_waiting.delete();
    tod_log.delete();
    gate_cancel_sets.delete();
    cancel_place_known = 1'b0;
    client_cancel_cycle.delete();
    response_shown = 1'b0;
    response_cycle.delete();
    response_value.delete();
    walk_low_seen = 1'b0;
    walk_low_accepted = 0;
    order_heads.delete();
    verdict_log.delete();
    audit_records_missing = 0;
    audit_cancels_seen = 0;
    audit_unexplained_gaps = 0;
    gate_cancels_seen = 0;
    axil_aw_busy = 1'b0;
    axil_w_busy = 1'b0;
    axil_ar_busy = 1'b0;
    axil_after_b = 1'b0;
    axil_b_hold = 1'b0;
    axil_r_hold = 1'b0;
  endfunction

  function automatic string verdict_text(bit accept, logic [7:0] reason, logic [7:0] session,
                                         logic [63:0] id, logic [31:0] sequence_number);
    return $sformatf(
        "accept %0b reason %02h session %0d id %016h seq %0d",
        accept,
        reason,
        session,
        id,
        sequence_number
    );
  endfunction

  // VERDICTS
  function automatic void check_verdict();
    while (model.verdict_q.size() != 0 && model.verdict_q[0].cycle < cycle) begin
      tb_error($sformatf(
               "missing verdict due at %0d: %s",
               model.verdict_q[0].cycle,
               verdict_text(
                   model.verdict_q[0].accept,
                   model.verdict_q[0].reason,
                   model.verdict_q[0].session,
                   model.verdict_q[0].client_order_id,
                   model.verdict_q[0].sequence_number
               )
               ));
      model.verdict_q.delete(0);
    end

    if (verdict_valid) begin
      verdicts_seen++;
      verdict_log[verdict_sequence] = {verdict_accept, verdict_reason};
      if (model.verdict_q.size() == 0 || model.verdict_q[0].cycle != cycle) begin
        tb_error($sformatf(
                 "unexpected verdict: %s",
                 verdict_text(
                     verdict_accept,
                     verdict_reason,
                     verdict_session,
                     verdict_client_order_id,
                     verdict_sequence
                 )
                 ));
        return;
      end
      if (!model.verdict_q[0].exact && model.settle_open_verdict(
              cycle, verdict_accept === 1'b1, verdict_reason
          ))
        tb_debug($sformatf("order %0d met no walker mark", verdict_sequence));
      if (verdict_accept !== model.verdict_q[0].accept ||
          verdict_reason !== model.verdict_q[0].reason ||
          verdict_session !== model.verdict_q[0].session ||
          verdict_client_order_id !== model.verdict_q[0].client_order_id ||
          verdict_sequence !== model.verdict_q[0].sequence_number)
        tb_error($sformatf(
                 "verdict mismatch\n  seen     %s\n  expected %s",
                 verdict_text(
                     verdict_accept,
                     verdict_reason,
                     verdict_session,
                     verdict_client_order_id,
                     verdict_sequence
                 ),
                 verdict_text(
                     model.verdict_q[0].accept,
                     model.verdict_q[0].reason,
                     model.verdict_q[0].session,
                     model.verdict_q[0].client_order_id,
                     model.verdict_q[0].sequence_number
                 )
                 ));
      else
        tb_debug($sformatf(
                 "verdict %s",
                 verdict_text(
                     verdict_accept,
                     verdict_reason,
                     verdict_session,
                     verdict_client_order_id,
                     verdict_sequence
                 )
                 ));
      model.verdict_q.delete(0);
    end else if (model.verdict_q.size() != 0 && model.verdict_q[0].cycle == cycle) begin
      tb_error($sformatf(
               "missing verdict: %s",
               verdict_text(
                   model.verdict_q[0].accept,
                   model.verdict_q[0].reason,
                   model.verdict_q[0].session,
                   model.verdict_q[0].client_order_id,
                   model.verdict_q[0].sequence_number
               )
               ));
      model.verdict_q.delete(0);
    end
  endfunction

  // EGRESS
  function automatic bit way_return_explained(int unsigned set);
    longint unsigned since;
    since = cancel_last_cycle > WAY_ORDER_SLACK ? cancel_last_cycle - WAY_ORDER_SLACK : 0;
    foreach (model.kill_rises[index]) if (model.kill_rises[index] >= since) return 1'b1;
    if (model.relap_known && model.relap_cycle >= since) return 1'b1;
    foreach (model.command_slots[index]) if (model.command_slots[index] >= since) return 1'b1;
    return client_cancel_cycle.exists(set) && client_cancel_cycle[set] >= since;
  endfunction

  function automatic void check_gate_cancel_way(order_beat0_t cancel);
    int unsigned set;
    int unsigned way;
    if (!model.order_place(cancel.session, cancel.client_order_id, set, way)) begin
      cancel_place_known = 1'b0;
      return;
    end
    if (cancel_place_known && set == cancel_last_set && way <= cancel_last_way &&
        !way_return_explained(set))
      tb_error($sformatf(
               "gate cancel of session %0d id %016h in set %0d way %0d after way %0d of the same set",
               cancel.session,
               cancel.client_order_id,
               set,
               way,
               cancel_last_way
               ));
    cancel_place_known = 1'b1;
    cancel_last_set = set;
    cancel_last_way = way;
    cancel_last_cycle = cycle;
  endfunction

  function automatic void check_gate_cancel(logic [BEAT_WIDTH-1:0] beat0,
                                            logic [BEAT_WIDTH-1:0] beat1,
                                            logic [EGRESS_USER_WIDTH-1:0] user);
    order_beat0_t cancel;
    cancel_key_t  key;
    egress_user_t fields;
    int unsigned  set;
    int unsigned  previous_set;
    cancel = beat0;
    fields = user;
    key = {cancel.session, cancel.client_order_id};
    gate_cancels_seen++;
    if (fields.sequence_number != SEQUENCE_WIDTH'(next_cancel_sequence))
      tb_error(
          $sformatf(
          "gate cancel sequence %0d, expected %0d", fields.sequence_number, next_cancel_sequence));
    next_cancel_sequence++;
    if (beat1 != '0) tb_error("gate cancel beat 1 is not zero");
    if (cancel.kind != KIND_ORDER || cancel.order_type != ORDER_CANCEL || cancel.client_data != '0
        || cancel.side > SIDE_SELL)
      tb_error($sformatf("malformed gate cancel beat 0 %064h", beat0));
    if (!model.gate_cancel_seen(beat0, beat1, user))
      tb_error($sformatf(
               "gate cancel of session %0d id %016h not allowed by the model (seq %0d)",
               cancel.session,
               cancel.client_order_id,
               fields.sequence_number
               ));
    if (!model.gate_cancel_in_order(beat0, set, previous_set))
      tb_error($sformatf(
               "gate cancel of session %0d id %016h in set %0d after set %0d, with no new lap granted",
               cancel.session,
               cancel.client_order_id,
               set,
               previous_set
               ));
    gate_cancel_sets.push_back(set);
    check_gate_cancel_way(cancel);
    egress_cancel_key[fields.sequence_number] = key;
    if (audit_cancel_key.exists(
            fields.sequence_number
        ) && audit_cancel_key[fields.sequence_number] != key)
      tb_error($sformatf(
               "gate cancel %0d names another order on egress than on audit", fields.sequence_number
               ));
  endfunction

  function automatic void check_egress_record(logic [BEAT_WIDTH-1:0] beat0,
                                              logic [BEAT_WIDTH-1:0] beat1,
                                              logic [EGRESS_USER_WIDTH-1:0] user);
    order_beat0_t client;
    egress_records_seen++;
    if (user[0]) begin
      check_gate_cancel(beat0, beat1, user);
      return;
    end
    order_heads[user[32:1]] = beat0;
    client = beat0;
    if (client.order_type == ORDER_CANCEL)
      client_cancel_cycle[int'(open_set_hash(
          SESSION_INDEX_WIDTH'(client.session), client.client_order_id
      ))] = cycle;
    if (model.egress_q.size() == 0) begin
      tb_error($sformatf("unexpected egress record seq %0d beat0 %064h", user[32:1], beat0));
      return;
    end
    if (beat0 !== model.egress_q[0].beat0 || beat1 !== model.egress_q[0].beat1 ||
        user !== model.egress_q[0].tuser)
      tb_error($sformatf(
               "egress mismatch\n  seen     tuser %09h\n    %064h\n    %064h\n  expected tuser %09h\n    %064h\n    %064h",
               user,
               beat0,
               beat1,
               model.egress_q[0].tuser,
               model.egress_q[0].beat0,
               model.egress_q[0].beat1
               ));
    model.egress_q.delete(0);
  endfunction

  function automatic void watch_egress();
    if (egress_hold && !(m_egress_tvalid &&
                         {m_egress_tlast, m_egress_tuser, m_egress_tdata} === egress_held))
      tb_error("egress beat changed or withdrawn before it was taken");
    egress_hold = m_egress_tvalid && !m_egress_tready;
    egress_held = {m_egress_tlast, m_egress_tuser, m_egress_tdata};

    if (!(m_egress_tvalid && m_egress_tready)) return;
    if (!egress_mid) begin
      if (m_egress_tlast) tb_error("egress record of one beat");
      egress_beat0 = m_egress_tdata;
      egress_user0 = m_egress_tuser;
      egress_mid   = 1'b1;
    end else begin
      if (!m_egress_tlast) tb_error("egress record longer than two beats");
      if (m_egress_tuser !== egress_user0) tb_error("egress tuser differs between the two beats");
      check_egress_record(egress_beat0, m_egress_tdata, egress_user0);
      egress_mid = 1'b0;
    end
  endfunction

  // AUDIT
  // Where the model leaves the outcome open, only the identity of the record is compared.
  function automatic bit same_record(audit_record_t seen, audit_record_t expected, bit exact);
    seen.gap = 1'b0;
    expected.gap = 1'b0;
    if (!exact) begin
      seen.reason = '0;
      expected.reason = '0;
      seen.position_after = '0;
      expected.position_after = '0;
      seen.credit_after = '0;
      expected.credit_after = '0;
    end
    return seen === expected;
  endfunction

  function automatic string audit_text(audit_record_t record);
    return $sformatf(
        "kind %0d gap %0b reason %02h type %0d request %0d session %0d account %0d instrument %0d id %016h seq %0d epoch %0d tod %0d position %0d -> %0d credit %0d -> %0d",
        record.kind,
        record.gap,
        record.reason,
        record.event_type,
        record.request,
        record.session,
        record.account,
        record.instrument,
        record.client_order_id,
        record.sequence_number,
        record.epoch,
        record.timestamp,
        longint'($signed(
            record.position_before
        )),
        longint'($signed(
            record.position_after
        )),
        record.credit_before,
        record.credit_after
    );
  endfunction

  function automatic string position_text(audit_record_t record);
    longint net;
    longint unsigned open_buy;
    longint unsigned open_sell;
    order_entry_t entry;
    string text;
    text = "";
    if (record.kind == AUDIT_VERDICT && order_heads.exists(record.sequence_number))
      text = $sformatf("\n  order side %0d", order_heads[record.sequence_number].side);
    if (model.get_order(8'(record.session), record.client_order_id, entry))
      text = {
        text,
        $sformatf(
            "\n  model entry now: account %0d instrument %0d side %0d",
            entry.account,
            entry.instrument,
            entry.side
        )
      };
    if (!model.get_position(record.account, record.instrument, net, open_buy, open_sell))
      return {text, "\n  model has no position entry"};
    return {
      text,
      $sformatf(
          "\n  model position now: net %0d open buy %0d open sell %0d", net, open_buy, open_sell
      )
    };
  endfunction

  function automatic void log_tod();
    tod_log[cycle] = tod_ns;
    if (cycle >= TOD_LOG_CYCLES) tod_log.delete(cycle - TOD_LOG_CYCLES);
  endfunction

  // The slot of a gate cancel's visit is the last cycle of its window. Returns the number of
  // windows that showed the tod, and the slot when it is one.
  function automatic int unsigned visit_slot(logic [TOD_WIDTH-1:0] timestamp,
                                             output longint unsigned slot);
    int unsigned windows = 0;
    longint unsigned window_end;
    slot = 0;
    foreach (tod_log[logged]) begin
      if (tod_log[logged] !== timestamp || !streams_open || logged < open_cycle) continue;
      window_end = logged + longint'(PHASES - 1) - (logged - open_cycle) % longint'(PHASES);
      if (windows == 0 || window_end != slot) windows++;
      slot = window_end;
      tb_debug($sformatf("gate cancel tod %0d shown in cycle %0d, phase %0d", timestamp, logged,
                         phase_of(logged)));
    end
    return windows;
  endfunction

  function automatic void check_audit_cancel(audit_record_t record);
    cancel_key_t key;
    longint unsigned slot;
    int unsigned windows;
    string complaint;
    key = {8'(record.session), record.client_order_id};
    audit_cancels_seen++;
    if (record.gap) cancel_gap_since_record = 1'b1;
    if (!model.gate_cancel_audit_ok(record))
      tb_error($sformatf("gate cancel audit record not allowed by the model: %s", audit_text(record)
               ));
    windows = visit_slot(record.timestamp, slot);
    if (windows == 0)
      tb_error($sformatf(
               "gate cancel %0d: timestamp %0d was the tod of no cycle", record.sequence_number,
               record.timestamp));
    else if (windows > 1)
      tb_note($sformatf(
              "gate cancel %0d: visit not checked, its timestamp %0d was the tod of %0d windows",
              record.sequence_number,
              record.timestamp,
              windows
              ));
    else if (!model.gate_cancel_visit(record.sequence_number, record, slot, complaint))
      tb_error(complaint);
    if (audit_cancel_key.exists(record.sequence_number))
      tb_error($sformatf("second audit record of gate cancel %0d", record.sequence_number));
    audit_cancel_key[record.sequence_number] = key;
    if (egress_cancel_key.exists(
            record.sequence_number
        ) && egress_cancel_key[record.sequence_number] != key)
      tb_error($sformatf(
               "gate cancel %0d names another order on audit than on egress", record.sequence_number
               ));
  endfunction

  function automatic void check_audit_record(audit_record_t record, bit backpressured);
    int match;
    audit_records_seen++;
    if (record.kind == AUDIT_CANCEL) begin
      check_audit_cancel(record);
      return;
    end
    if (record.kind == AUDIT_ACCESS) begin
      tb_error($sformatf("audit record of kind 3: %s", audit_text(record)));
      return;
    end

    match = -1;
    if (!backpressured) begin
      if (model.audit_q.size() != 0) match = 0;
    end else begin
      for (int index = 0; index < model.audit_q.size(); index++) begin
        if (same_record(record, model.audit_q[index], model.audit_exact_q[index])) begin
          match = index;
          break;
        end
      end
    end

    if (match < 0) begin
      if (model.audit_q.size() == 0)
        tb_error($sformatf("unexpected audit record: %s", audit_text(record)));
      else
        tb_error($sformatf(
                 "unexpected audit record: %s\n  model's next %s (exact %0b)%s",
                 audit_text(
                     record
                 ),
                 audit_text(
                     model.audit_q[0]
                 ),
                 model.audit_exact_q[0],
                 position_text(
                     record
                 )
                 ));
      return;
    end
    if (!same_record(record, model.audit_q[match], model.audit_exact_q[match]))
      tb_error($sformatf(
               "audit mismatch\n  seen     %s\n  expected %s%s",
               audit_text(
                   record
               ),
               audit_text(
                   model.audit_q[match]
               ),
               position_text(
                   record
               )
               ));

    if (match != 0) begin
      if (!record.gap && !cancel_gap_since_record)
        tb_error($sformatf(
                 "%0d audit records missing before one without gap: %s\n  first missing %s (exact %0b)",
                 match,
                 audit_text(
                     record
                 ),
                 audit_text(
                     model.audit_q[0]
                 ),
                 model.audit_exact_q[0]
                 ));
      audit_records_missing += match;
    end else if (record.gap) begin
      if (!backpressured) tb_error($sformatf("gap without a drop: %s", audit_text(record)));
      else audit_unexplained_gaps++;
    end
    for (int index = 0; index <= match; index++) begin
      model.audit_q.delete(0);
      model.audit_exact_q.delete(0);
    end
    cancel_gap_since_record = 1'b0;
  endfunction

  function automatic void watch_audit();
    if (audit_hold && !(m_audit_tvalid && {m_audit_tlast, m_audit_tdata} === audit_held))
      tb_error("audit beat changed or withdrawn before it was taken");
    audit_hold = m_audit_tvalid && !m_audit_tready;
    audit_held = {m_audit_tlast, m_audit_tdata};
    if (m_audit_tvalid && !m_audit_tready) audit_backpressured = 1'b1;

    if (!(m_audit_tvalid && m_audit_tready)) return;
    if (!audit_mid) begin
      if (m_audit_tlast) tb_error("audit record of one beat");
      audit_beat0 = m_audit_tdata;
      audit_mid   = 1'b1;
    end else begin
      if (!m_audit_tlast) tb_error("audit record longer than two beats");
      audit_waiting.push_back({audit_backpressured, m_audit_tdata, audit_beat0});
      audit_mid = 1'b0;
    end
  endfunction

  // STATUS.WALKING
  // A read may sample STATUS in any cycle from its acceptance to its response. A walk ends only
  // after a full lap begun after its newest kill, one visit per window whose report slot no report
  // or state-table command took, so it cannot end before OPEN_SETS such windows have started.
  bit walk_low_seen;
  longint unsigned walk_low_accepted;  // last STATUS read that showed no walk

  function automatic int unsigned windows_free(longint unsigned from, longint unsigned through);
    longint unsigned first = (from - open_cycle) / longint'(PHASES);
    longint unsigned last = (through - open_cycle) / longint'(PHASES);
    int unsigned busy = 0;
    for (int index = report_windows.size() - 1; index >= 0; index--) begin
      if (report_windows[index] < first) break;
      if (report_windows[index] <= last) busy++;
    end
    foreach (model.command_slots[index]) begin
      longint unsigned slot = (model.command_slots[index] - open_cycle) / longint'(PHASES);
      if (model.command_slots[index] >= open_cycle && slot >= first && slot <= last) busy++;
    end
    return int'(last - first + 1) - busy;
  endfunction

  function automatic bit newest_kill_before(longint unsigned at, output longint unsigned rise);
    bit found = 1'b0;
    rise = 0;
    foreach (model.kill_rises[index]) begin
      if (model.kill_rises[index] + 1 <= at && model.kill_rises[index] >= rise) begin
        rise  = model.kill_rises[index];
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // A read of 0 shortly after a start may have sampled before the walk showed, so it ends only
  // the walks started some cycles before it. A cancel reject that grants a lap may start a walk of
  // its own once the report has applied.
  localparam longint unsigned KILL_SHOW_SLACK = 8;
  localparam longint unsigned RELAP_SHOW_SLACK = 64;

  function automatic bit walk_started_between(longint unsigned after, bit bounded,
                                              longint unsigned through);
    foreach (model.kill_rises[index]) begin
      if (model.kill_rises[index] <= through &&
          (!bounded || model.kill_rises[index] + KILL_SHOW_SLACK > after))
        return 1'b1;
    end
    return model.relap_known && model.relap_cycle <= through &&
        (!bounded || model.relap_cycle + RELAP_SHOW_SLACK > after);
  endfunction

  // The model may still derive a record again while an order's walker mark is open, so records
  // wait in arrival order until the gate's verdict has settled it.
  function automatic void check_waiting_audit();
    logic [AUDIT_BITS:0] waiting;
    while (audit_waiting.size() != 0 && !model.outcome_open()) begin
      waiting = audit_waiting.pop_front();
      check_audit_record(waiting[AUDIT_BITS-1:0], waiting[AUDIT_BITS]);
    end
  endfunction

  // AXI4-LITE RESPONSES
  function automatic void check_status_read(axil_expect_t expected);
    longint unsigned rise;
    int unsigned free_windows;
    if (expected.addr != REG_STATUS) return;

    if (s_axil_rdata[STATUS_WALKING]) begin
      if (!walk_started_between(walk_low_accepted, walk_low_seen, cycle))
        tb_error($sformatf(
                 "STATUS.walking read 1 (read taken at %0d) with no new kill since it last read 0 at %0d",
                 expected.cycle,
                 walk_low_accepted
                 ));
      return;
    end

    walk_low_seen = 1'b1;
    walk_low_accepted = expected.cycle;
    // The walker makes no visit before init is done, so a kill during init is counted from the
    // first window after it.
    if (streams_open && newest_kill_before(expected.cycle, rise)) begin
      free_windows = windows_free(rise < open_cycle ? open_cycle : rise, cycle);
      if (free_windows < OPEN_SETS)
        tb_error($sformatf(
                 "STATUS.walking read 0 (read taken at %0d), but only %0d windows with an idle report slot began after the kill in force at %0d",
                 expected.cycle,
                 free_windows,
                 rise
                 ));
    end
    if (expected.walk_due && model.walk_due(cycle))
      tb_error($sformatf(
               "STATUS.walking read 0 (read taken at %0d) with %0d gate cancels still due",
               expected.cycle,
               model.gate_cancels_missing()
               ));
    else model.walk_seen_idle(expected.cycle);
  endfunction

  // AXI4-LITE RESPONSES
  localparam int unsigned RESPONSES_KEPT = 16;
  longint unsigned response_since;  // first cycle of the pending write response
  bit response_shown;
  longint unsigned response_cycle[longint unsigned];  // of a table command, by its write cycle
  logic [1:0] response_value[longint unsigned];

  // A register read after a table command returns by the command's write response, which may
  // come after the read is taken.
  function automatic void check_read_data(axil_expect_t expected);
    longint unsigned command = expected.read.command_accepted;
    bit shown = response_cycle.exists(command);
    logic [31:0] data;
    logic [31:0] care;
    model.read_result(expected.read, expected.cycle, shown, shown ? response_cycle[command] : 0,
                      shown ? response_value[command] : RESP_OKAY, data, care);
    if ((s_axil_rdata & care) !== (data & care))
      tb_error(
          $sformatf(
          "read %03h: %08h, expected %08h in the bits %08h", expected.addr, s_axil_rdata, data, care
          ));
  endfunction

  function automatic void watch_axil();
    string complaint;
    if (!model.state_access_check(cycle, complaint)) tb_error(complaint);
    if (s_axil_bvalid && !response_shown) begin
      response_since = cycle;
      response_shown = 1'b1;
      if (write_expect_q.size() != 0 && {write_expect_q[0].addr[REG_ADDR_WIDTH-1:2], 2'b00} ==
          REG_TABLE_COMMAND) begin
        longint unsigned oldest;
        response_cycle[write_expect_q[0].cycle] = cycle;
        response_value[write_expect_q[0].cycle] = s_axil_bresp;
        if (response_cycle.size() > RESPONSES_KEPT) begin
          void'(response_cycle.first(oldest));
          response_cycle.delete(oldest);
          response_value.delete(oldest);
        end
      end
    end
    if (s_axil_bvalid && s_axil_bready) begin
      response_shown = 1'b0;
      if (write_expect_q.size() == 0) begin
        tb_error("write response without a write");
      end else begin
        if (write_expect_q[0].settles) begin
          if (!model.state_access_done(response_since, s_axil_bresp, complaint))
            tb_error(complaint);
        end else if (write_expect_q[0].exact && s_axil_bresp !== write_expect_q[0].resp)
          tb_error($sformatf(
                   "write %03h = %08h: response %0d, expected %0d",
                   write_expect_q[0].addr,
                   write_expect_q[0].data,
                   s_axil_bresp,
                   write_expect_q[0].resp
                   ));
        void'(write_expect_q.pop_front());
      end
    end
    if (s_axil_rvalid && s_axil_rready) begin
      if (read_expect_q.size() == 0) begin
        tb_error("read response without a read");
      end else begin
        if (s_axil_rresp !== read_expect_q[0].resp)
          tb_error($sformatf(
                   "read %03h: response %0d, expected %0d",
                   read_expect_q[0].addr,
                   s_axil_rresp,
                   read_expect_q[0].resp
                   ));
        else check_read_data(read_expect_q[0]);
        if (s_axil_rresp === RESP_OKAY) check_status_read(read_expect_q[0]);
        void'(read_expect_q.pop_front());
      end
    end
  endfunction

  // AXI4-LITE READY AND HOLD RULES
  // awready and wready stay low from their own handshake to the b handshake and are high in the
  // cycle after it. arready stays low from its handshake until the read data is taken. A response
  // held without ready keeps its value.
  function automatic void check_axil_rules();
    if (axil_b_hold && !(s_axil_bvalid && s_axil_bresp === axil_b_held))
      tb_error("write response changed or withdrawn before it was taken");
    if (axil_r_hold && !(s_axil_rvalid && {s_axil_rresp, s_axil_rdata} === axil_r_held))
      tb_error("read data changed or withdrawn before it was taken");
    axil_b_hold = s_axil_bvalid && !s_axil_bready;
    axil_b_held = s_axil_bresp;
    axil_r_hold = s_axil_rvalid && !s_axil_rready;
    axil_r_held = {s_axil_rresp, s_axil_rdata};

    if (axil_after_b) begin
      if (!s_axil_awready || !s_axil_wready)
        tb_error($sformatf(
                 "awready %0b and wready %0b in the cycle after the b handshake",
                 s_axil_awready,
                 s_axil_wready
                 ));
      axil_aw_busy = 1'b0;
      axil_w_busy  = 1'b0;
    end
    if (axil_aw_busy && s_axil_awready)
      tb_error("awready high before the write response was taken");
    if (axil_w_busy && s_axil_wready) tb_error("wready high before the write response was taken");
    if (axil_ar_busy && s_axil_arready && !(s_axil_rvalid && s_axil_rready))
      tb_error("arready high before the read data was taken");
    if (s_axil_rvalid && s_axil_rready) axil_ar_busy = 1'b0;
    if (s_axil_awvalid && s_axil_awready) axil_aw_busy = 1'b1;
    if (s_axil_wvalid && s_axil_wready) axil_w_busy = 1'b1;
    if (s_axil_arvalid && s_axil_arready) axil_ar_busy = 1'b1;
    axil_after_b = s_axil_bvalid && s_axil_bready;
  endfunction

  // OUTPUTS IN RESET
  localparam int unsigned RESET_TAIL = 2;  // cycles after rst_n rises that still count as reset
  int unsigned reset_tail;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n || reset_tail != 0) begin
        if (!rst_n) begin
          clear_on_reset();
          reset_tail = RESET_TAIL;
        end else begin
          reset_tail--;
        end
        // Not at the first edge after power-up: a reset derived inside the gate can start at 0 with
        // no falling edge, so the simulator clears its flops only at that edge.
        if (cycle != 0 &&
          (verdict_valid || m_egress_tvalid || m_audit_tvalid || s_axil_bvalid || s_axil_rvalid))
          tb_error("output valid while in reset");
      end else if (cycle != 0) begin
        // A clock that starts high gives an edge at time 0, before the reset has reached the flops.
        log_tod();
        check_verdict();
        watch_egress();
        watch_audit();
        check_waiting_audit();
        watch_axil();
        check_axil_rules();
      end
    end

endmodule
