package erd_model_pkg;
  import erd_pkg::*;

  // Fields are widened into int and 128-bit arithmetic on purpose, and Verilator does not count
  // class members read through a handle as used. The package also holds its helper classes.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // ROW IMAGES
  localparam int unsigned ROW_IMAGE_WIDTH = TABLE_DATA_WORDS * 32;
  localparam int unsigned INSTRUMENT_ROW_BITS = 244;
  localparam int unsigned ACCOUNT_ROW_BITS = 340;
  localparam int unsigned REF_ROW_BITS = 105;
  localparam int unsigned ORDER_ENTRY_BITS = 467;
  localparam int unsigned POSITION_ENTRY_BITS = 177;
  localparam int unsigned ACCOUNT_STATE_BITS = 304;
  localparam int unsigned TABLE_COUNT = 6;
  localparam int unsigned TABLE_ROW_BITS = 24;
  localparam int unsigned SESSION_KEY_BITS = SESSION_INDEX_WIDTH + COID_WIDTH;
  localparam int unsigned POSITION_KEY_BITS = ACCOUNT_FIELD_WIDTH + INSTRUMENT_FIELD_WIDTH;
  localparam int unsigned ORDER_CANCEL_PENDING_BIT = 105;
  localparam int unsigned ORDER_CANCEL_REQUESTED_BIT = 106;

  // TIMING OF THE GATE
  localparam longint unsigned WINDOW_CYCLES = 4;
  localparam longint unsigned KILL_WRITE_DELAY = 2;  // bit set from tw + 2
  localparam longint unsigned KILL_PIN_DELAY = 3;  // bit set from tp + 3
  localparam longint unsigned FEED_FOLD_DELAY = 2;
  localparam longint unsigned DRAIN_BOUND = 64 * WINDOW_CYCLES;
  localparam longint unsigned EMPTY_DRAIN_BOUND = 2 * WINDOW_CYCLES;
  localparam longint unsigned COUNTER_SETTLE = 48;
  localparam longint unsigned WALK_SETTLE = 8;  // a walk shows in STATUS by then
  localparam longint unsigned VISIT_KILL_READ = 10;  // kill bits of the ways a visit reads
  localparam longint unsigned VISIT_KILL_WRITTEN = 12;  // and of ways written in the round before
  localparam longint unsigned REJECT_REARM_DELAY = 18;  // from the last cycle of the report's window
  localparam int unsigned CANCELS_PAST_QUEUE = SKID_DEPTH / 2 + 1;  // a full skid and the port
  localparam longint unsigned HISTORY_CYCLES = 64;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam bit [127:0] ONE_TOKEN = 128'd1 << TOKEN_FRACTION_WIDTH;
  localparam bit [127:0] NOTIONAL_RANGE = 128'd1 << NOTIONAL_WIDTH;
  localparam bit [127:0] NOTIONAL_SATURATED = NOTIONAL_RANGE - 128'd1;
  localparam longint POSITION_FIGURE_MAX = (longint'(1) <<< 47) - 1;

  // CALL ORDER WITHIN ONE CYCLE
  localparam int SLOT_FRONT = 0;
  localparam int SLOT_WRITE = 1;
  localparam int SLOT_READ = 2;
  localparam int SLOT_PIN = 3;
  localparam int SLOT_REPORT = 4;
  localparam int SLOT_ORDER = 5;
  localparam int SLOT_REF = 6;

  typedef bit [ROW_IMAGE_WIDTH-1:0] row_image_t;
  typedef bit [2+TABLE_ROW_BITS:0] bank_key_t;  // {table id, row}
  typedef bit [SESSION_KEY_BITS-1:0] cancel_key_t;  // {session, client order id}

  // EXPECTATIONS
  typedef struct {
    longint unsigned cycle;
    bit accept;
    bit [7:0] reason;
    bit [7:0] session;
    bit [63:0] client_order_id;
    bit [31:0] sequence_number;
    bit exact;  // 0 while the outcome waits on a walker mark that may not have happened
  } verdict_expect_t;

  typedef struct {
    bit [255:0] beat0;
    bit [255:0] beat1;
    bit [32:0]  tuser;
  } egress_expect_t;

  // Timestamp, sequence number and epoch of a gate cancel depend on walker timing.
  typedef struct {
    bit [255:0] beat0;
    audit_record_t audit;
    int unsigned allowed;
    int unsigned required;
  } gate_cancel_t;

  typedef gate_cancel_t cancel_table_t[cancel_key_t];

  // A read of TABLE_STATUS or TABLE_DATA after a table command returns one of these, by whether
  // the command's write response was shown by the cycle after the read (read_result).
  typedef struct {
    bit [31:0] data;
    bit [31:0] care;  // bits that the specification fixes
    bit after_command;
    bit status;  // TABLE_STATUS, whose busy and error bits follow the command
    longint unsigned command_accepted;
    bit [31:0] answered_data;  // TABLE_DATA once a READ is answered OKAY
    bit [31:0] answered_care;
  } read_expect_t;

  // An entry written back with both cancel flags clear may get a cancel from a visit before the
  // WRITE's slot as well as one after it. Its first cancel after the WRITE tells which.
  typedef struct {
    cancel_key_t key;
    int unsigned slot;
    longint unsigned number;  // call of the WRITE
    int unsigned base;  // cancels of the key seen before
    int unsigned allowed;  // counts the WRITE left
    int unsigned required;
    bit slot_known;
    longint unsigned slot_cycle;  // last cycle of the WRITE's window
    bit cancel_known;
    bit [SEQUENCE_WIDTH-1:0] cancel_sequence;
    bit rekilled;  // a new kill met the entry's open mark
  } write_doubt_t;

  // A lap granted to a running walk. Its visits are those launched from `cycle` on, and a WRITE's
  // cycle follows its slot, which is known only once the reports of its windows are.
  typedef struct {
    int unsigned generation;
    longint unsigned number;  // call that granted it
    bit write;
    longint unsigned accepted;  // cycle the WRITE was accepted
    bit known;
    longint unsigned cycle;
  } lap_grant_t;

  typedef struct {
    int unsigned generation;
    int unsigned wraps;  // returns through set 0 of the walk up to this gate cancel
  } wrap_need_t;

  // A state-table command answered and waiting to be judged.
  typedef struct {
    longint unsigned call;
    longint unsigned accepted;
    longint unsigned answered;
    bit [1:0] response;
    bit rearms;
    bit candidates;  // a READ whose place in the sequence is still wanted
    string complaint;  // found when the next command placed it
  } access_answer_t;

  // INTERNAL RECORDS
  typedef enum int {
    CHANGE_ENABLE,
    CHANGE_GLOBAL,
    CHANGE_SESSION,
    CHANGE_ACCOUNT
  } change_kind_e;

  typedef struct {
    longint unsigned effective;
    change_kind_e kind;
    int unsigned index;
    bit [31:0] value;
  } timed_change_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned instrument;
    ref_row_t row;
  } feed_update_t;

  typedef enum int {
    CALL_WRITE,
    CALL_PIN_RISE,
    CALL_PIN_FALL,
    CALL_REPORT,
    CALL_ORDER,
    CALL_REF
  } call_kind_e;

  typedef struct {
    call_kind_e kind;
    longint unsigned cycle;
    bit [255:0] beat0;
    bit [255:0] beat1;
    bit tlast0;
    bit have_beat1;
    bit tlast1;
    bit [63:0] tod;
    bit [11:0] address;
    bit [31:0] data;
    bit [1:0] response;
    longint unsigned number;
  } call_t;

  // One state-table row as the model keeps it, to be taken out and put back whole.
  typedef struct {
    bit present;
    order_entry_t order;
    position_entry_t position;
    account_state_t account;
    bit invalid_present;
    row_image_t invalid;
    bit stale;
    bit uncertain_present;
    int unsigned uncertain;
  } row_store_t;

  typedef enum int {
    DRAIN_IDLE,
    DRAIN_BUSY,
    DRAIN_UNKNOWN
  } drain_e;

  // HELPERS
  function automatic int unsigned fold_index(bit [127:0] key, int unsigned key_bits,
                                             int unsigned index_bits);
    int unsigned index = 0;
    for (int unsigned i = 0; i < key_bits; i++) begin
      if (key[i]) index ^= 1 << (i % index_bits);
    end
    return index;
  endfunction

  function automatic int unsigned open_set_of(bit [SESSION_INDEX_WIDTH-1:0] session,
                                              bit [COID_WIDTH-1:0] client_order_id);
    return fold_index({59'b0, session, client_order_id}, SESSION_KEY_BITS, OPEN_SET_WIDTH);
  endfunction

  function automatic int unsigned position_set_of(bit [15:0] account, bit [15:0] instrument);
    return fold_index({96'b0, account, instrument}, POSITION_KEY_BITS, POSITION_SET_WIDTH);
  endfunction

  function automatic bit [127:0] magnitude(bit [PRICE_WIDTH-1:0] price);
    bit [PRICE_WIDTH-1:0] positive = price[PRICE_WIDTH-1] ? ~price + 1'b1 : price;
    return {88'b0, positive};
  endfunction

  function automatic longint signed_price(bit [PRICE_WIDTH-1:0] price);
    return longint'($signed(price));
  endfunction

  function automatic row_image_t row_mask(int unsigned width);
    row_image_t mask = '0;
    for (int unsigned i = 0; i < width; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic int unsigned row_bits(int unsigned table_id);
    case (table_id)
      TABLE_INSTRUMENT: return INSTRUMENT_ROW_BITS;
      TABLE_ACCOUNT: return ACCOUNT_ROW_BITS;
      TABLE_REF_PRICE: return REF_ROW_BITS;
      TABLE_OPEN_ORDER: return ORDER_ENTRY_BITS;
      TABLE_POSITION: return POSITION_ENTRY_BITS;
      default: return ACCOUNT_STATE_BITS;
    endcase
  endfunction

  function automatic int unsigned table_depth(int unsigned table_id);
    case (table_id)
      TABLE_INSTRUMENT, TABLE_REF_PRICE: return INSTRUMENTS;
      TABLE_OPEN_ORDER: return OPEN_SETS;
      TABLE_POSITION: return POSITION_SETS;
      default: return ACCOUNTS;
    endcase
  endfunction

  function automatic bit [127:0] saturate_notional(bit [127:0] value);
    return value > NOTIONAL_SATURATED ? NOTIONAL_SATURATED : value;
  endfunction

  // The audit field saturates at 2^47 - 1. A value below -2^47 cannot come from 48-bit fields.
  function automatic bit [47:0] worst_case(bit sell, longint net, longint unsigned open_buy,
                                           longint unsigned open_sell);
    longint worst = sell ? longint'(open_sell) - net : net + longint'(open_buy);
    if (worst > POSITION_FIGURE_MAX) return POSITION_FIGURE_MAX[47:0];
    return worst[47:0];
  endfunction

  // POSITION RANGE
  localparam longint NET_MAX = (longint'(1) << 47) - 1;
  localparam longint NET_MIN = -(longint'(1) << 47);
  localparam longint OPEN_MAX = (longint'(1) << 48) - 1;

  function automatic longint limit_net(longint net);
    if (net > NET_MAX) return NET_MAX;
    if (net < NET_MIN) return NET_MIN;
    return net;
  endfunction

  function automatic longint limit_open(longint open);
    if (open > OPEN_MAX) return OPEN_MAX;
    if (open < 0) return 0;
    return open;
  endfunction

  // A limit field above the net range is taken as its end.
  function automatic longint long_limit_of(account_row_t row);
    return longint'(row.long_limit) > NET_MAX ? NET_MAX : longint'(row.long_limit);
  endfunction

  function automatic longint short_limit_of(account_row_t row);
    return longint'(row.short_limit) > -NET_MIN ? -NET_MIN : longint'(row.short_limit);
  endfunction

  // Immutable once made, so state copies may share it.
  class erd_model_commit;
    longint unsigned accepted;
    longint unsigned boundary;
    row_image_t bank[bank_key_t];
    session_config_t session[SESSIONS];
    bit [63:0] max_age;
  endclass

  // Everything an event can change. A shallow copy is a full copy, because commits are immutable.
  class erd_model_state;
    // TIME BASE
    bit init_done;
    bit open_known;
    longint unsigned open_cycle;

    // CONTROL AND KILL
    bit control_enable;
    bit enable_in_force;
    timed_change_t changes[$];
    bit kill_global;
    bit [SESSIONS-1:0] kill_session;
    bit kill_account[int unsigned];
    bit walk_global;
    bit [SESSIONS-1:0] walk_session;
    bit walk_account[int unsigned];
    bit any_kill;
    bit walk_running;  // a walk may still run
    int unsigned walk_generation;  // walks started from idle
    int unsigned walk_laps;  // passes back through set 0 granted to the current walk
    longint unsigned last_walk_start;
    bit scan_due;  // a new kill whose marks wait for the orders that arrived before it
    bit walk_from_kill;  // the walk was started from idle by a kill bit
    longint unsigned walk_rise;  // cycle in which that bit went to 1
    int unsigned marked_in[int unsigned];  // walk generation of each walker mark
    longint unsigned scan_at;
    bit pin_rise_seen;
    bit pin_fall_seen;
    longint unsigned pin_rise;
    longint unsigned pin_fall;
    bit [31:0] kill_account_index;
    longint unsigned register_write[bit [11:0]];
    bit [31:0] register_before[bit [11:0]];  // read value in the cycle of the last write
    bit [31:0] register_before_care[bit [11:0]];

    // CONFIGURATION
    session_config_t shadow_session[SESSIONS];
    session_config_t active_session[SESSIONS];
    bit [63:0] shadow_max_age;
    bit [63:0] active_max_age;
    row_image_t open_bank[bank_key_t];
    row_image_t active_bank[bank_key_t];
    longint unsigned active_time;
    row_image_t config_table[bank_key_t];
    longint unsigned config_time[bank_key_t];
    erd_model_commit pending[$];
    erd_model_commit foreknown[$];
    bit [EPOCH_WIDTH-1:0] epoch;
    bit open_bank_index;
    bit drain_known;
    longint unsigned drain_boundary;
    int unsigned drain_rows;

    // REFERENCE PRICE FEED
    ref_row_t feed_row[int unsigned];
    longint unsigned feed_time[int unsigned];
    feed_update_t feed_pending[$];

    // STATE TABLES
    order_entry_t orders[int unsigned];  // set x WAYS + way, valid entries only
    row_image_t order_invalid[int unsigned];  // rows written with valid 0
    bit order_stale[int unsigned];  // freed rows with unknown contents
    int unsigned mark_uncertain[int unsigned];  // gate cancels due before the open mark
    position_entry_t positions[int unsigned];
    row_image_t position_invalid[int unsigned];
    bit position_stale[int unsigned];
    account_state_t account_state[int unsigned];
    bucket_t session_bucket[SESSIONS];

    // LEDGER FOR THE POSITION INVARIANT
    longint fill_net[bit [31:0]];
    bit ledger_suspended;

    // COUNTERS AND SEQUENCES
    bit [31:0] reason_counter[REASON_COUNTERS];
    bit [31:0] report_counter[8];
    bit [31:0] unknown_counter;
    bit [31:0] malformed_counter;
    bit [31:0] overfill_counter;
    bit [31:0] walker_counter;
    bit [SEQUENCE_WIDTH-1:0] order_sequence;
    bit [SEQUENCE_WIDTH-1:0] report_sequence;
    bit any_order;
    bit any_report;
    longint unsigned last_order;
    longint unsigned last_report;

    // TABLE ACCESS REGISTERS
    bit [31:0] table_select;
    bit [31:0] table_row;
    bit [31:0] table_data[TABLE_DATA_WORDS];
    bit table_data_exact[TABLE_DATA_WORDS];
    bit table_error;
    bit table_error_exact;
    bit any_table_command;
    longint unsigned last_table_command;
    bit commit_refused_since_command;  // TABLE_STATUS.error no longer follows the command
    bit error_before_command;
    bit error_before_exact;
    bit [31:0] data_before_command[TABLE_DATA_WORDS];
    bit data_before_exact[TABLE_DATA_WORDS];

    // STATE-TABLE COMMAND WAITING FOR ITS SLOT
    bit command_waiting;
    bit command_is_read;
    int unsigned command_table;
    int unsigned command_row;
    int unsigned command_way;
    longint unsigned command_next_window;  // first cycle of the next window it may take
    longint unsigned command_end_window;  // first cycle after its 16th window
    bit write_saved;
    longint unsigned write_saved_call;
    row_store_t write_before;  // the row as the events placed before the WRITE leave it

    // The 4-state members start unknown, and a simulator that randomizes unknown values would
    // otherwise enable random sessions.
    function new();
      table_error_exact = 1'b1;
      foreach (table_data_exact[i]) table_data_exact[i] = 1'b1;
      foreach (shadow_session[i]) shadow_session[i] = '0;
      foreach (active_session[i]) active_session[i] = '0;
      foreach (session_bucket[i]) session_bucket[i] = '0;
    endfunction

    function erd_model_state clone();
      clone = new this;
    endfunction
  endclass

  // An order whose outcome turns on a walker mark that may not have happened. The model goes on as
  // if the mark was made, and keeps the state before the order to take the other outcome.
  class erd_model_branch;
    bit [SEQUENCE_WIDTH-1:0] sequence_number;
    int unsigned slot;
    cancel_key_t key;
    longint unsigned first_call;
    int unsigned verdict_mark;  // pushes before the order
    int unsigned audit_mark;
    longint unsigned history_mark;
    erd_model_state state;
    cancel_table_t cancel_set;
  endclass

  class erd_ref_model;
    verdict_expect_t verdict_q[$];
    egress_expect_t egress_q[$];
    audit_record_t audit_q[$];
    bit audit_exact_q[$];  // one per audit_q record
    gate_cancel_t cancel_set[cancel_key_t];
    int unsigned cancel_seen[cancel_key_t];
    bit [SEQUENCE_WIDTH-1:0] gate_cancel_next;
    bit last_write_exact;
    bit last_write_settles;  // a state-table command, settled at its write response
    int unsigned invariant_errors;

    // STATE TABLE READS UNDER TRAFFIC
    bit keep_history;
    row_image_t read_candidates[$];  // what the last settled READ may have returned
    row_image_t read_candidate_care[$];  // bits of each that are specified
    bit read_history_complete;
    bit read_settled;  // the candidates of the last READ are known

    protected erd_model_state st;
    protected bit replaying;
    protected bit report_under_write;  // the row of a waiting WRITE holds its earlier image
    protected longint unsigned known_until;
    protected longint unsigned call_cycle;

    // WALK STARTS SEEN BY STATUS CHECKS
    longint unsigned kill_rises[$];  // first cycle each new kill bit is set
    longint unsigned command_slots[$];  // first cycle of each report slot a command took
    bit relap_known;
    longint unsigned relap_cycle;  // latest cancel reject that granted a lap

    // GATE CANCEL ORDER
    protected int unsigned order_generation;
    protected int unsigned order_last_set;
    protected int unsigned order_wraps;

    // STATE TABLE ACCESS
    // A command holds its own copy of the state before it, to undo itself if it finds no slot.
    protected bit access_open;
    protected bit access_answered;
    protected longint unsigned access_call;
    protected bit access_is_read;
    protected bit [1:0] access_answer;
    protected longint unsigned access_accepted;
    protected longint unsigned access_answer_cycle;
    protected int unsigned access_table;
    protected int unsigned access_row;
    protected int unsigned access_way;
    protected erd_model_state access_before;
    protected row_image_t access_written;
    protected bit access_rearms;  // an open-order WRITE accepted while a kill bit was set
    protected bit access_marked;  // the written entry was marked for the WRITE
    protected cancel_key_t access_mark_key;
    protected bit access_mark_existed;
    protected gate_cancel_t access_mark_before;
    protected access_answer_t answers_held[$];  // answered before the next command, judged later
    protected longint unsigned report_cycles[$];
    protected longint unsigned history_arrival[$];
    protected erd_model_state history_state[$];

    // CHECKPOINT
    // Orders and reports are evaluated at their call, but a COMMIT accepted later in the same
    // window can still reach their configuration read. The state before the oldest such event is
    // kept with every call since, and replayed once the COMMIT is known.
    protected bit cp_valid;
    protected erd_model_state cp_state;
    protected int unsigned cp_verdicts;  // pushed since the checkpoint
    protected int unsigned cp_audits;
    protected gate_cancel_t cp_cancel_set[cancel_key_t];
    protected call_t cp_log[$];
    protected longint unsigned cp_max_config;
    protected longint unsigned cp_first_call;

    // OPEN WALKER MARKS
    protected erd_model_branch branches[$];  // oldest first
    protected call_t branch_log[$];  // every call since the oldest branch's order
    protected call_t current_call;
    protected longint unsigned call_count;
    protected int unsigned verdicts_pushed;
    protected int unsigned audits_pushed;
    protected longint unsigned history_dropped;

    // DECISIONS KEPT FOR REPLAYS, BY CALL NUMBER
    protected bit refused_calls[longint unsigned];  // state-table commands answered SLVERR
    protected int unsigned rearm_required[longint unsigned];  // cancels a rearming WRITE requires
    protected bit write_visit_before[longint unsigned];  // first cancel after a WRITE came before its slot

    // WRITES WAITING ON THEIR FIRST GATE CANCEL
    protected write_doubt_t write_doubts[$];
    protected longint unsigned visit_of_cancel[bit [SEQUENCE_WIDTH-1:0]];  // slot cycle, by sequence

    // LAPS GRANTED, AND GATE CANCELS THAT RETURNED THROUGH SET 0 WAITING ON THEIR VISIT
    protected lap_grant_t lap_grants[$];
    protected wrap_need_t wrap_needs[bit [SEQUENCE_WIDTH-1:0]];
    protected longint unsigned visit_ahead[bit [SEQUENCE_WIDTH-1:0]];  // audit record came first

    // EGRESS
    protected bit any_egress_stall;
    protected longint unsigned last_egress_stall;

    // KILL BITS BY CYCLE
    protected timed_change_t kill_history[$];  // in call order

    // LAP OF THE OPEN COMMAND
    protected bit access_lap;  // the command granted a lap
    protected int unsigned access_lap_generation;
    protected longint unsigned access_relap;  // relap_cycle it set
    protected longint unsigned access_lap_walk_start;  // last_walk_start it set
    protected longint unsigned access_lap_walk_start_before;
    protected bit access_relap_known_before;
    protected longint unsigned access_relap_before;

    function new();
      invariant_errors = 0;
      reset_all();
    endfunction

    // API: RESET AND TIME BASE

    function void reset_all();
      st = new();
      verdict_q.delete();
      egress_q.delete();
      audit_q.delete();
      audit_exact_q.delete();
      cancel_set.delete();
      cancel_seen.delete();
      gate_cancel_next = '0;
      last_write_exact = 1'b1;
      replaying = 1'b0;
      known_until = 0;
      cp_valid = 1'b0;
      cp_log.delete();
      cp_cancel_set.delete();
      branches.delete();
      branch_log.delete();
      refused_calls.delete();
      rearm_required.delete();
      write_visit_before.delete();
      write_doubts.delete();
      visit_of_cancel.delete();
      lap_grants.delete();
      wrap_needs.delete();
      visit_ahead.delete();
      any_egress_stall = 1'b0;
      last_egress_stall = 0;
      kill_history.delete();
      access_lap = 1'b0;
      call_count = 0;
      verdicts_pushed = 0;
      audits_pushed = 0;
      history_dropped = 0;
      last_write_settles = 1'b0;
      call_cycle = 0;
      order_generation = 0;
      order_last_set = 0;
      order_wraps = 0;
      kill_rises.delete();
      command_slots.delete();
      relap_known = 1'b0;
      access_open = 1'b0;
      access_answered = 1'b0;
      answers_held.delete();
      report_cycles.delete();
      read_candidates.delete();
      read_candidate_care.delete();
      history_arrival.delete();
      history_state.delete();
      if (keep_history) start_history();
    endfunction

    // Keeps a copy of the state after every event, so that a READ made during traffic can be
    // checked against every place in the sequence that it may take.
    function void start_history();
      keep_history = 1'b1;
      history_dropped += history_arrival.size();
      history_arrival.delete();
      history_state.delete();
      history_arrival.push_back(call_cycle);
      history_state.push_back(st.clone());
    endfunction

    function void streams_open(longint unsigned cycle);
      begin_call(cycle, SLOT_FRONT);
      st.open_known = 1'b1;
      st.open_cycle = cycle;
      st.init_done  = 1'b1;
    endfunction

    // API: EVENTS

    function void axil_write(longint unsigned cycle_accepted, bit [11:0] addr, bit [31:0] data,
                             output bit [1:0] expected_resp);
      call_t call;
      begin_call(cycle_accepted, SLOT_WRITE);
      last_write_settles = 1'b0;
      expected_resp = do_write(cycle_accepted, addr, data);
      call = empty_call(CALL_WRITE, cycle_accepted);
      call.address = addr;
      call.data = data;
      call.response = expected_resp;
      track_call(call, 1'b0, 0);
      note_event(cycle_accepted);
    endfunction

    function void axil_read(longint unsigned cycle_accepted, bit [11:0] addr,
                            output read_expect_t expected, output bit [1:0] expected_resp);
      begin_call(cycle_accepted, SLOT_READ);
      read_register(cycle_accepted, addr, expected);
      expected_resp = RESP_OKAY;
    endfunction

    // What a read accepted in cycle `accepted` returns. After a table command, `shown` tells
    // whether the command's write response has been seen, first in cycle `answered` with
    // `response`. The read returns the result from tb - 1 on, and TABLE_STATUS reads busy from
    // tw + 1 until then.
    function void read_result(read_expect_t expected, longint unsigned accepted, bit shown,
                              longint unsigned answered, bit [1:0] response, output bit [31:0] data,
                              output bit [31:0] care);
      bit done = shown && answered <= accepted + 1;
      data = expected.data;
      care = expected.care;
      if (!expected.after_command) return;
      if (expected.status) begin
        if (done) begin
          data = '0;
          data[TABLE_STATUS_ERROR] = response == RESP_SLVERR;
          care = '1;
        end else if (accepted > expected.command_accepted) begin
          data = '0;
          data[TABLE_STATUS_BUSY] = 1'b1;
          care = '1;
        end
      end else if (done && response == RESP_OKAY) begin
        data = expected.answered_data;
        care = expected.answered_care;
      end
    endfunction

    function void kill_pin_rise(longint unsigned cycle_first_high);
      begin_call(cycle_first_high, SLOT_PIN);
      track_call(empty_call(CALL_PIN_RISE, cycle_first_high), 1'b0, 0);
      do_pin_rise(cycle_first_high);
    endfunction

    // Added to the agreed calls: the cycle in which kill_pin is first sampled low again.
    function void kill_pin_fall(longint unsigned cycle_first_low);
      begin_call(cycle_first_low, SLOT_PIN);
      track_call(empty_call(CALL_PIN_FALL, cycle_first_low), 1'b0, 0);
      do_pin_fall(cycle_first_low);
    endfunction

    function void report(longint unsigned cycle, bit [255:0] beat, bit tlast, bit [63:0] tod);
      call_t call = empty_call(CALL_REPORT, cycle);
      begin_call(cycle, SLOT_REPORT);
      call.beat0 = beat;
      call.tlast0 = tlast;
      call.tod = tod;
      track_call(call, 1'b1, config_cycle(cycle));
      report_event(cycle, beat, tlast, tod);
      report_cycles.push_back(cycle);
      note_event(cycle);
    endfunction

    function void order(longint unsigned t0, bit [255:0] beat0, bit tlast0, bit have_beat1,
                        bit [255:0] beat1, bit tlast1, bit [63:0] tod);
      call_t call = empty_call(CALL_ORDER, t0);
      begin_call(t0 + 1, SLOT_ORDER);
      call.beat0 = beat0;
      call.tlast0 = tlast0;
      call.have_beat1 = have_beat1;
      call.beat1 = beat1;
      call.tlast1 = tlast1;
      call.tod = tod;
      track_call(call, 1'b1, config_cycle(t0));
      do_order(t0, beat0, tlast0, have_beat1, beat1, tlast1, tod);
      note_event(t0);
    endfunction

    function void ref_price(longint unsigned cycle, bit [127:0] beat, bit [63:0] tod);
      call_t call = empty_call(CALL_REF, cycle);
      begin_call(cycle, SLOT_REF);
      call.beat0 = {128'b0, beat};
      call.tod   = tod;
      track_call(call, 1'b0, 0);
      do_ref_price(cycle, beat, tod);
    endfunction

    // API: READ-BACK

    function bit get_position(bit [15:0] account, bit [15:0] instrument, output longint net,
                              output longint unsigned open_buy, output longint unsigned open_sell);
      int unsigned index;
      net = 0;
      open_buy = 0;
      open_sell = 0;
      if (!find_position(account, instrument, index)) return 1'b0;
      net = longint'($signed(st.positions[index].net));
      open_buy = longint'(st.positions[index].open_buy);
      open_sell = longint'(st.positions[index].open_sell);
      return 1'b1;
    endfunction

    function void get_account(bit [15:0] account, output bit [95:0] open_notional,
                              output bit [95:0] executed_notional);
      account_state_t state = account_state_of(account);
      open_notional = state.open_notional;
      executed_notional = state.executed_notional;
    endfunction

    function bit get_order(bit [7:0] session, bit [63:0] client_order_id,
                           output order_entry_t entry);
      int unsigned index;
      entry = '0;
      if (session >= SESSIONS || !find_order(session[4:0], client_order_id, index)) return 1'b0;
      entry = st.orders[index];
      return 1'b1;
    endfunction

    // Set and way of the open entry with this key.
    function bit order_place(bit [7:0] session, bit [63:0] client_order_id,
                             output int unsigned set, output int unsigned way);
      int unsigned index;
      set = 0;
      way = 0;
      if (session >= SESSIONS || !find_order(session[4:0], client_order_id, index)) return 1'b0;
      set = index / WAYS;
      way = index % WAYS;
      return 1'b1;
    endfunction

    function int unsigned reason_count(int code);
      return (code >= 0 && code < REASON_COUNTERS) ? st.reason_counter[code] : 0;
    endfunction

    function int unsigned report_count(int report_type);
      return (report_type >= 0 && report_type < 8) ? st.report_counter[report_type] : 0;
    endfunction

    function int unsigned unknown_reports();
      return st.unknown_counter;
    endfunction

    function int unsigned malformed_reports();
      return st.malformed_counter;
    endfunction

    function int unsigned overfills();
      return st.overfill_counter;
    endfunction

    // Marks made by the model, an upper bound of the gate cancels the walker issues.
    function int unsigned walker_cancels();
      scan_now();
      return st.walker_counter;
    endfunction

    function bit [EPOCH_WIDTH-1:0] epoch();
      return st.epoch;
    endfunction

    // API: OPEN OUTCOMES

    // Whether the entry of this key may or may not carry a walker mark.
    function bit mark_open(bit [7:0] session, bit [63:0] client_order_id);
      int unsigned index;
      if (session >= SESSIONS) return 1'b0;
      if (!find_order(session[SESSION_INDEX_WIDTH-1:0], client_order_id, index)) return 1'b0;
      return st.mark_uncertain.exists(index);
    endfunction

    // Gate cancels of this key that the model allows and requires in all, counted from reset.
    function void cancel_bounds(bit [7:0] session, bit [63:0] client_order_id,
                                output int unsigned allowed, output int unsigned required);
      cancel_key_t key = {session[SESSION_INDEX_WIDTH-1:0], client_order_id};
      scan_now();
      allowed  = cancel_set.exists(key) ? cancel_set[key].allowed : 0;
      required = cancel_set.exists(key) ? cancel_set[key].required : 0;
    endfunction

    // A cycle in which egress was not ready, which can hold back the walker's gate cancels.
    function void egress_not_ready(longint unsigned cycle);
      any_egress_stall  = 1'b1;
      last_egress_stall = cycle;
    endfunction

    // Audit records must wait while this is 1, because later events may still be derived again.
    function bit outcome_open();
      return branches.size() != 0;
    endfunction

    // Takes the gate's answer to the order at the head of verdict_q, whose outcome turns on an open
    // walker mark. An answer other than the marked outcome selects the unmarked one, which is then
    // derived again with every event after it and compared like any other verdict. Returns 1 when
    // the gate showed no mark.
    function bit settle_open_verdict(longint unsigned now, bit accept, bit [7:0] reason);
      int position = -1;
      if (verdict_q.size() == 0 || verdict_q[0].exact) return 1'b0;
      foreach (branches[i]) begin
        if (branches[i].sequence_number == verdict_q[0].sequence_number) position = i;
      end
      if (position < 0) begin
        count_error($sformatf(
                    "no open branch for the verdict of order %0d", verdict_q[0].sequence_number));
        verdict_q[0].exact = 1'b1;
        return 1'b0;
      end
      if (accept == verdict_q[0].accept && reason == verdict_q[0].reason) begin
        keep_mark(branches[position].slot, branches[position].key);
        return 1'b0;
      end
      take_unmarked(position, now);
      return 1'b1;
    endfunction

    // API: GATE CANCELS

    // Checks one gate-originated egress record and counts it against its key.
    function bit gate_cancel_seen(bit [255:0] beat0, bit [255:0] beat1, bit [32:0] tuser);
      cancel_key_t key = {beat0[28:24], beat0[127:64]};
      bit ok = tuser[0] && tuser[32:1] == gate_cancel_next && beat1 == '0;
      int unsigned index;
      scan_now();
      gate_cancel_next++;
      if (!cancel_set.exists(key)) ok = 1'b0;
      else if (cancel_set[key].beat0 != beat0 || seen_count(key) >= cancel_set[key].allowed) begin
        ok = 1'b0;
      end
      cancel_seen[key] = seen_count(key) + 1;
      foreach (write_doubts[i]) begin
        if (write_doubts[i].key == key && !write_doubts[i].cancel_known && seen_count(
                key
            ) == write_doubts[i].base + 1) begin
          write_doubts[i].cancel_known = 1'b1;
          write_doubts[i].cancel_sequence = tuser[32:1];
        end
      end
      begin
        string complaint = settle_write_doubts();
        if (complaint != "") count_error(complaint);
      end

      // A cancel seen after the kill was cleared comes from a mark made before the clear, unless
      // it may be the cancel of a visit before a WRITE that cleared the mark.
      if (find_order(
              beat0[28:24], beat0[127:64], index
          ) && st.mark_uncertain.exists(
              index
          ) && seen_count(
              key
          ) > st.mark_uncertain[index] && !write_doubted(
              key
          ))
        keep_mark(index, key);
      return ok;
    endfunction

    // Takes the slot of the visit that made gate cancel `sequence_number`, the last cycle of its
    // window, which the testbench finds from the timestamp of the cancel's audit record. The entry's
    // scope must be killed in one of the cycles in which that visit samples the kill bits. The slot
    // also settles a WRITE that waits on this cancel.
    function bit gate_cancel_visit(bit [SEQUENCE_WIDTH-1:0] sequence_number, audit_record_t record,
                                   longint unsigned slot_cycle, output string complaint);
      scan_now();
      complaint = "";
      if (!scope_killed(
              record.session, record.account, slot_cycle + VISIT_KILL_READ
          ) && !scope_killed(
              record.session, record.account, slot_cycle + VISIT_KILL_WRITTEN
          ))
        complaint = $sformatf(
            "gate cancel %0d of session %0d account %0d id %016h from a visit at %0d, with its scope not killed at %0d or %0d",
            sequence_number,
            record.session,
            record.account,
            record.client_order_id,
            slot_cycle,
            slot_cycle + VISIT_KILL_READ,
            slot_cycle + VISIT_KILL_WRITTEN
        );
      if (!sequence_behind(sequence_number, gate_cancel_next))
        visit_ahead[sequence_number] = slot_cycle;
      if (wrap_needs.exists(sequence_number)) begin
        wrap_need_t need = wrap_needs[sequence_number];
        int unsigned laps = laps_before(need.generation, slot_cycle);
        wrap_needs.delete(sequence_number);
        if (laps < need.wraps && complaint == "")
          complaint = $sformatf(
              "gate cancel %0d is return %0d through set 0 of its walk, but only %0d laps were granted before its visit at %0d",
              sequence_number,
              need.wraps,
              laps,
              slot_cycle
          );
      end
      // The record can come before the WRITE that waits on this cancel, so every slot is kept
      // until the cancel has been seen on egress.
      visit_of_cancel[sequence_number] = slot_cycle;
      if (write_doubts.size() != 0) begin
        string settled = settle_write_doubts();
        if (complaint == "") complaint = settled;
      end
      return complaint == "";
    endfunction

    function bit gate_cancel_audit_ok(audit_record_t record);
      cancel_key_t   key = {record.session, record.client_order_id};
      audit_record_t expected;
      scan_now();
      if (!cancel_set.exists(key)) return 1'b0;
      expected = cancel_set[key].audit;
      return record.kind == AUDIT_CANCEL && record.reason == '0 && record.event_type == 4'd1 &&
          record.request == '0 && record.account == expected.account &&
          record.instrument == expected.instrument && record.position_before == '0 &&
          record.position_after == '0 && record.credit_before == '0 && record.credit_after == '0;
    endfunction

    // Gate cancels of a walk leave in ascending set order. Only a lap granted by a later kill or a
    // cancel reject may go back through set 0.
    function bit gate_cancel_in_order(bit [255:0] beat0, output int unsigned set,
                                      output int unsigned previous);
      set = open_set_of(beat0[28:24], beat0[127:64]);
      if (order_generation != st.walk_generation) begin
        order_generation = st.walk_generation;
        order_last_set = 0;
        order_wraps = 0;
      end
      previous = order_last_set;
      order_last_set = set;
      if (set < previous) begin
        wrap_need_t need;
        order_wraps++;
        need.generation = order_generation;
        need.wraps = order_wraps;
        if (!visit_ahead.exists(gate_cancel_next - 1)) wrap_needs[gate_cancel_next-1] = need;
        else if (laps_before(need.generation, visit_ahead[gate_cancel_next-1]) < need.wraps)
          return 1'b0;
      end
      visit_ahead.delete(gate_cancel_next - 1);
      return set >= previous || order_wraps <= st.walk_laps;
    endfunction

    // Laps of walk `generation` whose visits include one launched in cycle `visit`. A WRITE's lap
    // counts only from the cycle after its slot, the first window after its acceptance with no
    // report, which has ended before the visit's window when the lap counts.
    protected function int unsigned laps_before(int unsigned generation, longint unsigned visit);
      int unsigned laps = 0;
      foreach (lap_grants[i]) begin
        if (lap_grants[i].generation != generation) continue;
        if (!lap_grants[i].known) begin
          longint unsigned first = config_cycle(lap_grants[i].accepted);
          for (int window = 0; window < int'(ACCESS_WAIT_WINDOWS); window++) begin
            longint unsigned start = first + WINDOW_CYCLES * longint'(window);
            if (start + WINDOW_CYCLES - 1 >= visit) break;
            if (!report_between(start, start + WINDOW_CYCLES - 1, visit)) begin
              lap_grants[i].known = 1'b1;
              lap_grants[i].cycle = start + WINDOW_CYCLES;
              break;
            end
          end
        end
        if (lap_grants[i].known && lap_grants[i].cycle <= visit) laps++;
      end
      return laps;
    endfunction

    // WRITEs whose entry's count of gate cancels was decided, and those still waiting.
    function void write_decisions(output int unsigned decided, output int unsigned waiting);
      decided = write_visit_before.size();
      waiting = write_doubts.size();
    endfunction

    // A walk ends only when its last gate cancel has been taken into the skid buffer. More cancels
    // due than the skid buffer and the port can hold therefore show as a walk.
    function bit walk_due(longint unsigned cycle);
      return gate_cancels_missing() > CANCELS_PAST_QUEUE &&
          cycle >= st.last_walk_start + WALK_SETTLE;
    endfunction

    // A STATUS read accepted in cycle `accepted` showed no walk, so the next kill starts a new one.
    function void walk_seen_idle(longint unsigned accepted);
      if (accepted >= st.last_walk_start + WALK_SETTLE) st.walk_running = 1'b0;
    endfunction

    // Keys whose required cancels were not all reported through gate_cancel_seen.
    function int unsigned gate_cancels_missing();
      int unsigned missing = 0;
      scan_now();
      foreach (cancel_set[key]) begin
        if (seen_count(key) < cancel_set[key].required) missing++;
      end
      return missing;
    endfunction

    // API: STATE TABLE ACCESS

    // A command is offered to the report slots of the 16 windows whose phase-0 cycle follows its
    // acceptance, and takes the first in which no report arrived, ahead of any walker visit. `answered` is the
    // first cycle of its write response. A refused command is undone at once and judged later.
    function bit state_access_done(longint unsigned answered, bit [1:0] response,
                                   output string complaint);
      complaint = "";
      if (!access_open) return 1'b1;
      access_open = 1'b0;
      if (response == RESP_SLVERR) begin
        complaint = refuse_access();
      end else if (response != RESP_OKAY) begin
        complaint = $sformatf("state-table command accepted at %0d answered %0d", access_accepted,
                              response);
        return 1'b0;
      end
      access_answered = 1'b1;
      access_answer = response;
      access_answer_cycle = answered;
      return complaint == "";
    endfunction

    // Judges the response once every window begun before it has ended. The slot is the first idle
    // window k, walk or not, and the response comes by the cycle after window k + 5. SLVERR comes
    // in the cycle after the 16th window, and only when none of the 16 was idle. A command answered
    // before the next one was accepted waits for its judgement in answers_held.
    function bit state_access_check(longint unsigned cycle, output string complaint);
      complaint = "";
      while (answers_held.size() != 0 && cycle >= answers_held[0].answered + WINDOW_CYCLES) begin
        access_answer_t answer = answers_held.pop_front();
        complaint = answer.complaint;
        if (complaint == "") void'(judge_access(answer, cycle, 1'b0, complaint));
        if (complaint != "") return 1'b0;
      end
      if (!access_answered || cycle < access_answer_cycle + WINDOW_CYCLES) return 1'b1;
      access_answered = 1'b0;
      return judge_access(open_answer(access_is_read), cycle, 1'b1, complaint);
    endfunction

    protected function access_answer_t open_answer(bit candidates);
      access_answer_t answer;
      answer.call = access_call;
      answer.accepted = access_accepted;
      answer.answered = access_answer_cycle;
      answer.response = access_answer;
      answer.rearms = access_rearms;
      answer.candidates = candidates;
      answer.complaint = "";
      return answer;
    endfunction

    // With `place` clear, only the response is judged, and the slot was placed before.
    protected function bit judge_access(access_answer_t answer, longint unsigned cycle, bit place,
                                        output string complaint);
      longint unsigned first = config_cycle(answer.accepted);
      longint unsigned refusal = first + WINDOW_CYCLES * ACCESS_WAIT_WINDOWS;
      longint unsigned taken = 0;
      int idle_window = -1;
      complaint = "";
      for (int window = 0; window < int'(ACCESS_WAIT_WINDOWS); window++) begin
        longint unsigned start = first + WINDOW_CYCLES * longint'(window);
        if (start >= answer.answered) break;
        if (!report_between(start, start + 3, cycle)) begin
          taken = start;
          idle_window = window;
          break;
        end
      end

      if (answer.response == RESP_SLVERR) begin
        if (idle_window >= 0)
          complaint = $sformatf(
              "state-table command accepted at %0d refused, but window %0d after it had no report",
              answer.accepted,
              idle_window + 1
          );
        else if (answer.answered != refusal)
          complaint = $sformatf(
              "state-table command accepted at %0d refused at %0d, expected at %0d",
              answer.accepted,
              answer.answered,
              refusal
          );
        return complaint == "";
      end

      if (idle_window < 0) begin
        complaint = $sformatf(
            "state-table command accepted at %0d answered OKAY at %0d, but no window of the %0d after it was idle before that",
            answer.accepted,
            answer.answered,
            ACCESS_WAIT_WINDOWS
        );
        return 1'b0;
      end
      if (place) command_slots.push_back(taken);
      if (place && answer.rearms && taken > relap_cycle) relap_cycle = taken;
      foreach (lap_grants[i]) begin
        if (place && lap_grants[i].write && lap_grants[i].number == answer.call) begin
          lap_grants[i].known = 1'b1;
          lap_grants[i].cycle = taken + WINDOW_CYCLES;
        end
      end
      if (answer.answered > taken + 6 * WINDOW_CYCLES) begin
        complaint = $sformatf(
            "state-table command accepted at %0d took window %0d at %0d but was answered at %0d, after %0d",
            answer.accepted,
            idle_window + 1,
            taken,
            answer.answered,
            taken + 6 * WINDOW_CYCLES
        );
        return 1'b0;
      end
      if (!place) return 1'b1;

      // The READ comes after every event of the windows before its slot, and its order against
      // an order of its own window is free.
      if (answer.candidates) collect_candidates(taken, taken + WINDOW_CYCLES);
      foreach (write_doubts[i]) begin
        if (write_doubts[i].number == answer.call) begin
          write_doubts[i].slot_known = 1'b1;
          write_doubts[i].slot_cycle = taken + WINDOW_CYCLES - 1;
        end
      end
      complaint = settle_write_doubts();
      return complaint == "";
    endfunction

    function bit state_access_pending();
      return access_open;
    endfunction

    // Whether an image read after a settled READ is one the row held at a place the access could
    // take in the sequence.
    function bit state_read_matches(row_image_t image);
      if (!read_settled) return 1'b0;
      foreach (read_candidates[i]) begin
        if ((image & read_candidate_care[i]) == read_candidates[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // TIME AND CHECKPOINT

    protected function call_t empty_call(call_kind_e kind, longint unsigned cycle);
      call_t call;
      call.kind = kind;
      call.cycle = cycle;
      call.beat0 = '0;
      call.beat1 = '0;
      call.tlast0 = 1'b0;
      call.have_beat1 = 1'b0;
      call.tlast1 = 1'b0;
      call.tod = '0;
      call.address = '0;
      call.data = '0;
      call.response = '0;
      call.number = 0;
      return call;
    endfunction

    function longint unsigned config_cycle(longint unsigned cycle);
      longint offset;
      if (!st.open_known) return cycle + 1;
      offset = longint'(cycle) - longint'(st.open_cycle);
      offset = ((offset % longint'(WINDOW_CYCLES)) + longint'(WINDOW_CYCLES)) %
          longint'(WINDOW_CYCLES);
      return cycle + WINDOW_CYCLES - longint'(offset);
    endfunction

    protected function void begin_call(longint unsigned now, int slot);
      call_cycle = now;
      if (!replaying) begin
        known_until = (slot > SLOT_WRITE || now == 0) ? now : now - 1;
        if (cp_valid && cp_max_config <= known_until + 1) begin
          cp_valid = 1'b0;
          cp_log.delete();
          cp_cancel_set.delete();
        end
      end
      apply_time(now);
    endfunction

    protected function void track_call(call_t call, bit is_event, longint unsigned config_read);
      if (replaying) return;
      call.number  = call_count++;
      current_call = call;
      if (branches.size() != 0) branch_log.push_back(call);
      if (is_event && !cp_valid && config_read > known_until + 1) begin
        cp_first_call = call.number;
        cp_state = st.clone();
        cp_verdicts = 0;
        cp_audits = 0;
        cp_cancel_set = cancel_set;
        cp_log.delete();
        cp_max_config = 0;
        cp_valid = 1'b1;
      end
      if (!cp_valid) return;
      cp_log.push_back(call);
      if (is_event && config_read > cp_max_config) cp_max_config = config_read;
    endfunction

    protected function void rollback(longint unsigned now, erd_model_commit commit);
      call_t log[$] = cp_log;
      bit write_exact = last_write_exact;

      // The testbench pops the queues from the front meanwhile, so only the pushes since the
      // checkpoint are taken back, from the back.
      if (verdict_q.size() < cp_verdicts || audit_q.size() < cp_audits) begin
        invariant_errors++;
        $error("model: expectations of a replayed window were consumed before the COMMIT at %0d",
               now);
      end
      take_back(cp_verdicts, cp_audits);
      cancel_set = cp_cancel_set;
      st = cp_state.clone();
      st.foreknown.push_back(commit);

      // Branches opened since the checkpoint are opened again by the replay if they still apply.
      while (branches.size() != 0 && branches[$].first_call >= cp_first_call)
      void'(branches.pop_back());
      foreach (branches[i]) branches[i].state.foreknown.push_back(commit);
      trim_branch_log(cp_first_call);

      replaying = 1'b1;
      foreach (log[i]) replay(log[i]);
      replaying = 1'b0;
      apply_time(now);
      last_write_exact = write_exact;

      // The kept states of the replayed events are stale, so the history starts again here.
      if (keep_history) begin
        history_dropped += history_arrival.size();
        history_arrival.delete();
        history_state.delete();
        history_arrival.push_back(now);
        history_state.push_back(st.clone());
      end
    endfunction

    // Pops the newest expectations, which the testbench has not reached yet.
    protected function void take_back(int unsigned verdicts, int unsigned audits);
      repeat (verdicts) begin
        if (verdict_q.size() == 0) break;
        void'(verdict_q.pop_back());
        verdicts_pushed--;
      end
      repeat (audits) begin
        if (audit_q.size() == 0) break;
        void'(audit_q.pop_back());
        void'(audit_exact_q.pop_back());
        audits_pushed--;
      end
      cp_verdicts = cp_verdicts > verdicts ? cp_verdicts - verdicts : 0;
      cp_audits   = cp_audits > audits ? cp_audits - audits : 0;
    endfunction

    // Keeps the calls before `first`, and none once no branch is open.
    protected function void trim_branch_log(longint unsigned first);
      if (branches.size() == 0) begin
        branch_log.delete();
        return;
      end
      while (branch_log.size() != 0 && branch_log[$].number >= first) void'(branch_log.pop_back());
      while (branch_log.size() != 0 && branch_log[0].number < branches[0].first_call)
      void'(branch_log.pop_front());
    endfunction

    // WALKER MARK BRANCHES

    protected function bit branch_on(int unsigned slot, cancel_key_t key);
      foreach (branches[i]) if (branches[i].slot == slot && branches[i].key == key) return 1'b1;
      return 1'b0;
    endfunction

    protected function void open_branch(erd_model_state prior, cancel_table_t cancels,
                                        bit [SEQUENCE_WIDTH-1:0] sequence_number, int unsigned slot,
                                        cancel_key_t key);
      erd_model_branch branch = new();
      branch.sequence_number = sequence_number;
      branch.slot = slot;
      branch.key = key;
      branch.first_call = current_call.number;
      branch.verdict_mark = verdicts_pushed;
      branch.audit_mark = audits_pushed;
      branch.history_mark = history_dropped + history_arrival.size();
      branch.state = prior;
      branch.cancel_set = cancels;
      if (branches.size() == 0) begin
        branch_log.delete();
        branch_log.push_back(current_call);
      end
      branches.push_back(branch);
    endfunction

    // Settles an open mark in one copy of the state. With the mark made, its gate cancel is
    // required, and without it no further cancel is allowed.
    protected function void settle_mark(erd_model_state state, ref cancel_table_t cancels,
                                        input int unsigned slot, input cancel_key_t key,
                                        input bit marked);
      int unsigned  seen;
      order_entry_t entry;
      if (!state.mark_uncertain.exists(slot) || !state.orders.exists(slot)) return;
      entry = state.orders[slot];
      if ({entry.session, entry.client_order_id} != key) return;
      seen = state.mark_uncertain[slot];
      state.mark_uncertain.delete(slot);
      if (!marked) begin
        entry.cancel_requested = 1'b0;
        entry.cancel_pending = 1'b0;
        state.orders[slot] = entry;
      end
      if (!cancels.exists(key)) return;
      if (marked && cancels[key].required < seen + 1) cancels[key].required = seen + 1;
      if (!marked) begin
        cancels[key].allowed = seen;
        if (cancels[key].required > seen) cancels[key].required = seen;
      end
    endfunction

    protected function void settle_everywhere(int unsigned slot, cancel_key_t key, bit marked);
      settle_mark(st, cancel_set, slot, key, marked);
      foreach (branches[i])
      settle_mark(branches[i].state, branches[i].cancel_set, slot, key, marked);
      if (cp_valid) settle_mark(cp_state, cp_cancel_set, slot, key, marked);
    endfunction

    // The mark was made, which is what the model assumed, so only its branch is closed.
    protected function void keep_mark(int unsigned slot, cancel_key_t key);
      for (int i = int'(branches.size()) - 1; i >= 0; i--) begin
        if (branches[i].slot != slot || branches[i].key != key) continue;
        foreach (verdict_q[j]) begin
          if (verdict_q[j].sequence_number == branches[i].sequence_number)
            verdict_q[j].exact = 1'b1;
        end
        branches.delete(i);
      end
      settle_everywhere(slot, key, 1'b1);
      trim_branch_log(call_count);
    endfunction

    // The mark was not made. The state before the order is taken back, the entry loses its flags,
    // and every call since is applied again. Branches opened after this one open again where the
    // replay still meets an open mark.
    protected function void take_unmarked(int position, longint unsigned now);
      erd_model_branch branch = branches[position];
      call_t log[$];
      bit write_exact = last_write_exact;
      bit cp_inside = cp_valid && cp_first_call >= branch.first_call;

      foreach (branch_log[i])
      if (branch_log[i].number >= branch.first_call) log.push_back(branch_log[i]);
      while (branches.size() > position) void'(branches.pop_back());
      trim_branch_log(branch.first_call);
      foreach (branches[i])
      settle_mark(branches[i].state, branches[i].cancel_set, branch.slot, branch.key, 1'b0);
      if (cp_valid && !cp_inside)
        settle_mark(cp_state, cp_cancel_set, branch.slot, branch.key, 1'b0);
      take_back(verdicts_pushed - branch.verdict_mark, audits_pushed - branch.audit_mark);
      st = branch.state.clone();
      cancel_set = branch.cancel_set;
      settle_mark(st, cancel_set, branch.slot, branch.key, 1'b0);
      while (history_arrival.size() != 0 &&
             history_dropped + history_arrival.size() > branch.history_mark) begin
        void'(history_arrival.pop_back());
        void'(history_state.pop_back());
      end

      replaying = 1'b1;
      foreach (log[i]) begin
        if (cp_inside && log[i].number == cp_first_call) begin
          cp_state = st.clone();
          cp_cancel_set = cancel_set;
          cp_verdicts = 0;
          cp_audits = 0;
        end
        replay(log[i]);
        if (keep_history && log[i].kind inside {CALL_WRITE, CALL_REPORT, CALL_ORDER}) begin
          history_arrival.push_back(log[i].cycle);
          history_state.push_back(st.clone());
        end
      end
      replaying = 1'b0;
      apply_time(now);
      last_write_exact = write_exact;

      if (seen_count(
              branch.key
          ) > (cancel_set.exists(
              branch.key
          ) ? cancel_set[branch.key].allowed : 0))
        count_error($sformatf(
                    "session %0d id %016h had a gate cancel, but its order %0d showed no mark",
                    branch.key[COID_WIDTH+:SESSION_INDEX_WIDTH],
                    branch.key[COID_WIDTH-1:0],
                    branch.sequence_number
                    ));
    endfunction

    protected function void replay(call_t call);
      bit [1:0] response;
      current_call = call;
      if (branches.size() != 0) branch_log.push_back(call);
      case (call.kind)
        CALL_WRITE: begin
          begin_call(call.cycle, SLOT_WRITE);
          response = do_write(call.cycle, call.address, call.data);
          if (response != call.response) begin
            invariant_errors++;
            $error("model: replayed write to 0x%03h changed its response", call.address);
          end
        end
        CALL_PIN_RISE: begin
          begin_call(call.cycle, SLOT_PIN);
          do_pin_rise(call.cycle);
        end
        CALL_PIN_FALL: begin
          begin_call(call.cycle, SLOT_PIN);
          do_pin_fall(call.cycle);
        end
        CALL_REPORT: begin
          begin_call(call.cycle, SLOT_REPORT);
          report_event(call.cycle, call.beat0, call.tlast0, call.tod);
        end
        CALL_ORDER: begin
          begin_call(call.cycle + 1, SLOT_ORDER);
          do_order(call.cycle, call.beat0, call.tlast0, call.have_beat1, call.beat1, call.tlast1,
                   call.tod);
        end
        default: begin
          begin_call(call.cycle, SLOT_REF);
          do_ref_price(call.cycle, call.beat0[127:0], call.tod);
        end
      endcase
    endfunction

    protected function void apply_time(longint unsigned now);
      int i = 0;

      // register effects
      while (i < st.changes.size()) begin
        if (st.changes[i].effective <= now) begin
          apply_change(st.changes[i]);
          st.changes.delete(i);
        end else begin
          i++;
        end
      end

      // commits
      while (st.pending.size() > 0 && st.pending[0].boundary <= now) begin
        apply_commit(st.pending.pop_front());
      end

      // marks of a kill now in force
      if (st.scan_due && st.scan_at <= now) scan_now();

      // reference prices no later order can miss
      while (st.feed_pending.size() > 0 && st.feed_pending[0].cycle + FEED_FOLD_DELAY <= now) begin
        feed_update_t update = st.feed_pending.pop_front();
        st.feed_row[update.instrument]  = update.row;
        st.feed_time[update.instrument] = update.cycle;
      end
    endfunction

    protected function void apply_change(timed_change_t change);
      case (change.kind)
        CHANGE_ENABLE:  st.enable_in_force = change.value[0];
        CHANGE_GLOBAL:  st.kill_global = change.value[0];
        CHANGE_SESSION: st.kill_session = change.value;
        default: begin
          if (change.value[0]) st.kill_account[change.index] = 1'b1;
          else st.kill_account.delete(change.index);
        end
      endcase
    endfunction

    // The previous active bank has drained by now, because a COMMIT is refused while it drains.
    protected function void apply_commit(erd_model_commit commit);
      foreach (st.active_bank[key]) begin
        st.config_table[key] = st.active_bank[key];
        st.config_time[key]  = st.active_time;
      end
      st.active_bank = commit.bank;
      st.active_time = commit.boundary;
      st.active_session = commit.session;
      st.active_max_age = commit.max_age;
      st.epoch++;
      st.open_bank_index = !st.open_bank_index;
      st.drain_known = 1'b1;
      st.drain_boundary = commit.boundary;
      st.drain_rows = commit.bank.size();
    endfunction

    // CONFIGURATION VIEWS

    protected function bit committed_row(bank_key_t key, longint unsigned config_read,
                                         output row_image_t image, output longint unsigned written);
      bit found = 1'b0;
      image   = '0;
      written = 0;
      foreach (st.pending[i]) begin
        if (st.pending[i].boundary <= config_read && st.pending[i].bank.exists(key)) begin
          image   = st.pending[i].bank[key];
          written = st.pending[i].boundary;
          found   = 1'b1;
        end
      end
      foreach (st.foreknown[i]) begin
        if (st.foreknown[i].boundary <= config_read && st.foreknown[i].bank.exists(key)) begin
          image   = st.foreknown[i].bank[key];
          written = st.foreknown[i].boundary;
          found   = 1'b1;
        end
      end
      return found;
    endfunction

    protected function row_image_t config_row(bank_key_t key, longint unsigned config_read,
                                              output longint unsigned written);
      row_image_t image;
      if (committed_row(key, config_read, image, written)) return image;
      if (st.active_bank.exists(key)) begin
        written = st.active_time;
        return st.active_bank[key];
      end
      if (st.config_table.exists(key)) begin
        written = st.config_time[key];
        return st.config_table[key];
      end
      written = 0;
      return '0;
    endfunction

    protected function bank_key_t key_of(int unsigned table_id, int unsigned row);
      return {3'(table_id), 24'(row)};
    endfunction

    protected function instrument_row_t instrument_at(bit [15:0] instrument,
                                                      longint unsigned config_read);
      longint unsigned written;
      row_image_t image;
      if (instrument >= INSTRUMENTS) return '0;
      image = config_row(key_of(TABLE_INSTRUMENT, instrument), config_read, written);
      return image[INSTRUMENT_ROW_BITS-1:0];
    endfunction

    protected function account_row_t account_at(bit [15:0] account, longint unsigned config_read);
      longint unsigned written;
      row_image_t image;
      if (account >= ACCOUNTS) return '0;
      image = config_row(key_of(TABLE_ACCOUNT, account), config_read, written);
      return image[ACCOUNT_ROW_BITS-1:0];
    endfunction

    // The newer of the feed and the configuration path wins, and the feed wins a tie.
    protected function ref_row_t ref_at(bit [15:0] instrument, longint unsigned feed_before,
                                        longint unsigned config_read, output bit from_feed);
      longint unsigned written;
      row_image_t image;
      ref_row_t feed;
      longint unsigned feed_cycle = 0;
      bit feed_found = 1'b0;
      from_feed = 1'b0;
      if (instrument >= INSTRUMENTS) return '0;
      image = config_row(key_of(TABLE_REF_PRICE, instrument), config_read, written);
      if (st.feed_row.exists(instrument)) begin
        feed = st.feed_row[instrument];
        feed_cycle = st.feed_time[instrument];
        feed_found = 1'b1;
      end
      foreach (st.feed_pending[i]) begin
        if (st.feed_pending[i].instrument == instrument && st.feed_pending[i].cycle < feed_before)
        begin
          feed = st.feed_pending[i].row;
          feed_cycle = st.feed_pending[i].cycle;
          feed_found = 1'b1;
        end
      end
      if (feed_found && feed_cycle >= written) begin
        from_feed = 1'b1;
        return feed;
      end
      return image[REF_ROW_BITS-1:0];
    endfunction

    protected function session_config_t session_at(int unsigned session,
                                                   longint unsigned config_read);
      session_config_t selected = st.active_session[session];
      foreach (st.pending[i]) begin
        if (st.pending[i].boundary <= config_read) selected = st.pending[i].session[session];
      end
      foreach (st.foreknown[i]) begin
        if (st.foreknown[i].boundary <= config_read) selected = st.foreknown[i].session[session];
      end
      return selected;
    endfunction

    protected function bit [63:0] max_age_at(longint unsigned config_read);
      bit [63:0] age = st.active_max_age;
      foreach (st.pending[i])
      if (st.pending[i].boundary <= config_read) age = st.pending[i].max_age;
      foreach (st.foreknown[i]) begin
        if (st.foreknown[i].boundary <= config_read) age = st.foreknown[i].max_age;
      end
      return age;
    endfunction

    protected function bit [EPOCH_WIDTH-1:0] epoch_at(longint unsigned config_read);
      bit [EPOCH_WIDTH-1:0] value = st.epoch;
      foreach (st.pending[i]) if (st.pending[i].boundary <= config_read) value++;
      foreach (st.foreknown[i]) if (st.foreknown[i].boundary <= config_read) value++;
      return value;
    endfunction

    // A drain of `rows` rows from `boundary`, in `cycle`.
    protected function drain_e drain_after(bit known, longint unsigned boundary, int unsigned rows,
                                           longint unsigned cycle);
      if (!known) return DRAIN_IDLE;
      if (rows == 0) return cycle < boundary + EMPTY_DRAIN_BOUND ? DRAIN_UNKNOWN : DRAIN_IDLE;
      if (cycle + WINDOW_CYCLES < boundary + WINDOW_CYCLES * rows) return DRAIN_BUSY;
      return cycle < boundary + DRAIN_BOUND ? DRAIN_UNKNOWN : DRAIN_IDLE;
    endfunction

    protected function drain_e drain_state(longint unsigned cycle);
      drain_e state = drain_after(st.drain_known, st.drain_boundary, st.drain_rows, cycle);
      // A second COMMIT before the first one's boundary is taken as accepted, but not exactly.
      if (st.pending.size() > 0 && state == DRAIN_IDLE) state = DRAIN_UNKNOWN;
      return state;
    endfunction

    // STATE LOOKUPS

    protected function bit find_order(bit [SESSION_INDEX_WIDTH-1:0] session,
                                      bit [COID_WIDTH-1:0] client_order_id,
                                      output int unsigned index);
      int unsigned set = open_set_of(session, client_order_id);
      index = 0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        int unsigned slot = set * WAYS + way;
        if (st.orders.exists(
                slot
            ) && st.orders[slot].session == session &&
                st.orders[slot].client_order_id == client_order_id) begin
          index = slot;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function bit free_order_way(int unsigned set, output int unsigned index);
      index = 0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (!st.orders.exists(set * WAYS + way)) begin
          index = set * WAYS + way;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function bit find_position(bit [15:0] account, bit [15:0] instrument,
                                         output int unsigned index);
      int unsigned set = position_set_of(account, instrument);
      index = 0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        int unsigned slot = set * WAYS + way;
        if (st.positions.exists(
                slot
            ) && st.positions[slot].account == account &&
                st.positions[slot].instrument == instrument) begin
          index = slot;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function bit free_position_way(int unsigned set, output int unsigned index);
      index = 0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (!st.positions.exists(set * WAYS + way)) begin
          index = set * WAYS + way;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function void position_values(bit [15:0] account, bit [15:0] instrument,
                                            output longint net, output longint unsigned open_buy,
                                            output longint unsigned open_sell);
      void'(get_position(account, instrument, net, open_buy, open_sell));
    endfunction

    protected function account_state_t account_state_of(bit [15:0] account);
      return st.account_state.exists(account) ? st.account_state[account] : '0;
    endfunction

    // Saturates at 2^96 - 1, because the executed part alone may already be saturated.
    protected function bit [127:0] credit_used(bit [15:0] account);
      account_state_t state = account_state_of(account);
      return saturate_notional({32'b0, state.open_notional} + {32'b0, state.executed_notional});
    endfunction

    protected function bit [127:0] reserve_quantity(order_entry_t entry);
      bit [127:0] live = {96'b0, entry.live.leaves};
      bit [127:0] requested = {96'b0, entry.requested.leaves};
      if (entry.replace_pending && requested > live) return requested;
      return live;
    endfunction

    protected function bit [127:0] reserve_notional(order_entry_t entry);
      bit [127:0] live = {32'b0, entry.live.open_notional};
      bit [127:0] requested = {32'b0, entry.requested.open_notional};
      if (entry.replace_pending && requested > live) return requested;
      return live;
    endfunction

    // Moves the open quantity of one side and the open notional of the account.
    protected function void move_exposure(bit [15:0] account, bit [15:0] instrument, bit sell,
                                          longint delta_quantity, bit [127:0] notional_old,
                                          bit [127:0] notional_new);
      int unsigned index;
      account_state_t state = account_state_of(account);
      if (find_position(account, instrument, index)) begin
        position_entry_t position = st.positions[index];
        if (sell)
          position.open_sell = 48'(limit_open(longint'(position.open_sell) + delta_quantity));
        else position.open_buy = 48'(limit_open(longint'(position.open_buy) + delta_quantity));
        st.positions[index] = position;
        free_position_if_empty(index);
      end else if (delta_quantity != 0) begin
        count_error($sformatf(
                    "no position entry for account %0d instrument %0d", account, instrument));
      end
      state.open_notional = state.open_notional - notional_old[95:0] + notional_new[95:0];
      st.account_state[account] = state;
    endfunction

    protected function void free_position_if_empty(int unsigned index);
      position_entry_t position = st.positions[index];
      if (position.net == '0 && position.open_buy == '0 && position.open_sell == '0) begin
        st.positions.delete(index);
        st.position_stale[index] = 1'b1;
        st.position_invalid.delete(index);
      end
    endfunction

    protected function bit kill_set_anywhere();
      return st.walk_global || st.walk_session != '0 || st.walk_account.size() > 0;
    endfunction

    // Calls are numbered once they return, so a live call has the next number.
    protected function longint unsigned this_call();
      return replaying ? current_call.number : call_count;
    endfunction

    protected function bit write_pending(int unsigned slot);
      return access_open && !access_is_read && access_table == TABLE_OPEN_ORDER &&
          access_row * WAYS + access_way == slot;
    endfunction

    protected function int unsigned seen_count(cancel_key_t key);
      return cancel_seen.exists(key) ? cancel_seen[key] : 0;
    endfunction

    protected function void count_error(string message);
      invariant_errors++;
      $error("model: %s", message);
    endfunction

    // TOKEN BUCKETS

    protected function bit [127:0] refill(bucket_t bucket, bit [63:0] tod, bit [31:0] rate,
                                          bit [15:0] burst);
      bit [ 63:0] elapsed = tod - bucket.bucket_time;
      bit [127:0] level = {80'b0, bucket.bucket_level};
      bit [127:0] cap = {112'b0, burst} << TOKEN_FRACTION_WIDTH;
      // A step backwards adds nothing but is still clipped to the burst.
      if (!elapsed[63]) level = level + {64'b0, elapsed} * {96'b0, rate};
      return level > cap ? cap : level;
    endfunction

    // STATIC CHECK ARITHMETIC

    protected function bit tick_aligned(bit [127:0] price_magnitude, instrument_row_t row);
      bit [127:0] quotient = (price_magnitude * {87'b0, row.tick_recip}) >> TICK_RECIP_SHIFT;
      if (row.tick_size == '0) return 1'b0;
      return quotient * {96'b0, row.tick_size} == price_magnitude;
    endfunction

    protected function bit lot_aligned(bit [31:0] quantity, instrument_row_t row);
      bit [127:0] wide = {96'b0, quantity};
      bit [127:0] quotient = (wide * {95'b0, row.lot_recip}) >> LOT_RECIP_SHIFT;
      if (row.lot_size == '0) return 1'b0;
      return quotient * {96'b0, row.lot_size} == wide;
    endfunction

    protected function bit outside_collar(bit [PRICE_WIDTH-1:0] price, bit sell,
                                          bit [PRICE_WIDTH-1:0] reference_price,
                                          instrument_row_t row);
      bit [31:0] field = sell ? row.collar_sell : row.collar_buy;
      longint bound;
      if (row.collar_bps) begin
        bit [127:0] scaled = magnitude(
            reference_price
        ) * {112'b0, field[15:0]} * {105'b0, BPS_SCALE};
        scaled = scaled >> BPS_SHIFT;
        bound  = longint'(scaled[62:0]);
      end else begin
        bound = longint'($signed(field));
      end
      if (sell) return signed_price(price) < signed_price(reference_price) - bound;
      return signed_price(price) > signed_price(reference_price) + bound;
    endfunction

    // ORDERS

    protected function void do_order(longint unsigned t0, bit [255:0] beat0, bit tlast0,
                                     bit have_beat1, bit [255:0] beat1, bit tlast1, bit [63:0] tod);
      order_beat0_t head = beat0;
      order_beat1_t tail = have_beat1 ? beat1 : '0;
      bit [SEQUENCE_WIDTH-1:0] sequence_number = st.order_sequence;
      longint unsigned config_read = config_cycle(t0);
      bit [SESSION_INDEX_WIDTH-1:0] session = head.session[SESSION_INDEX_WIDTH-1:0];
      bit framing, bad_field, session_in_range, account_in_range, instrument_in_range;
      bit buckets_used;
      bit is_new, is_cancel, is_replace, sell, figure_sell, exact, accept, reference_from_feed;
      session_config_t session_config;
      account_row_t account_row;
      instrument_row_t instrument_row;
      ref_row_t reference_row;
      bit [127:0] price_magnitude, unit_notional, notional;
      bit [127:0] session_level, account_level;
      bit [7:0] reason;
      int unsigned match_index, free_index, position_index, free_position_index;
      bit match_found, free_found, position_found, free_position_found;
      order_entry_t entry;
      longint net;
      longint unsigned open_buy, open_sell;
      bit [127:0] delta_quantity, delta_notional;
      account_state_t  account_state;
      audit_record_t   record;
      verdict_expect_t verdict;
      erd_model_state  prior;
      cancel_table_t   cancels_before;

      // A cancel or replace of an entry whose mark is open may open a branch here.
      if (head.order_type != ORDER_NEW && find_order(
              session, head.client_order_id, match_index
          ) && st.mark_uncertain.exists(
              match_index
          ) && !branch_on(
              match_index, {session, head.client_order_id}
          )) begin
        prior = st.clone();
        cancels_before = cancel_set;
      end

      // DECODE
      st.order_sequence++;
      st.any_order = 1'b1;
      st.last_order = t0;
      framing = !have_beat1 || tlast0 || !tlast1 || head.kind != KIND_ORDER;
      bad_field = head.order_type > ORDER_REPLACE || head.side > SIDE_SELL;
      is_new = head.order_type == ORDER_NEW;
      is_cancel = head.order_type == ORDER_CANCEL;
      is_replace = head.order_type == ORDER_REPLACE;
      sell = head.side[0];
      session_in_range = head.session < SESSIONS;
      account_in_range = head.account < ACCOUNTS;
      instrument_in_range = head.instrument < INSTRUMENTS;
      session_config = session_in_range ? session_at(session, config_read) : '0;
      account_row = account_at(head.account, config_read);
      instrument_row = instrument_at(head.instrument, config_read);
      reference_row = ref_at(head.instrument, t0, config_read, reference_from_feed);
      price_magnitude = magnitude(tail.price);
      unit_notional = price_magnitude * {104'b0, instrument_row.multiplier};
      notional = {96'b0, tail.quantity} * unit_notional;
      exact = 1'b1;

      // EGRESS
      if (!replaying) begin
        egress_expect_t forward;
        forward.beat0 = beat0;
        forward.beat1 = have_beat1 ? beat1 : '0;
        forward.tuser = {sequence_number, 1'b0};
        egress_q.push_back(forward);
      end

      // STATIC CHECKS
      reason = REASON_NONE;
      if (framing) reason = REASON_FRAMING;
      else if (bad_field) reason = REASON_BAD_FIELD;
      else if (!st.enable_in_force) reason = REASON_GATE_DISABLED;
      else if (!session_in_range || !session_config.enabled) reason = REASON_UNKNOWN_SESSION;
      else if (!account_in_range || !account_row.valid) reason = REASON_UNKNOWN_ACCOUNT;
      else if (!instrument_in_range || !instrument_row.valid) reason = REASON_UNKNOWN_INSTRUMENT;
      else if (st.kill_global) reason = REASON_KILL_GLOBAL;
      else if (st.kill_session[session]) reason = REASON_KILL_SESSION;
      else if (st.kill_account.exists(head.account)) reason = REASON_KILL_ACCOUNT;
      else if (!is_cancel) begin
        if (tail.quantity == '0) reason = REASON_BAD_QUANTITY;
        else if (tail.quantity > account_row.max_quantity) reason = REASON_MAX_QUANTITY;
        else if (notional > {64'b0, account_row.max_notional}) reason = REASON_MAX_NOTIONAL;
        else if (!tick_aligned(price_magnitude, instrument_row)) reason = REASON_TICK;
        else if (!lot_aligned(tail.quantity, instrument_row)) reason = REASON_LOT;
        else if (instrument_row.restricted[account_row.account_class]) reason = REASON_RESTRICTED;
        else if (!reference_row.valid) reason = REASON_REF_MISSING;
        else if (tod - reference_row.stamp > max_age_at(config_read)) reason = REASON_REF_STALE;
        else if (outside_collar(tail.price, sell, reference_row.price, instrument_row)) begin
          reason = REASON_COLLAR;
        end
      end

      // BUCKET REFILL
      // An order rejected with GATE_DISABLED leaves both buckets as they were.
      buckets_used = !framing && !bad_field && reason != REASON_GATE_DISABLED;
      account_state = account_state_of(head.account);
      session_level = '0;
      account_level = '0;
      if (buckets_used) begin
        if (session_in_range) begin
          session_level =
              refill(st.session_bucket[session], tod, session_config.rate, session_config.burst);
        end
        if (account_in_range) begin
          bucket_t bucket;
          bucket.bucket_level = account_state.bucket_level;
          bucket.bucket_time = account_state.bucket_time;
          account_level = refill(bucket, tod, account_row.rate, account_row.burst);
        end
      end

      // EXPOSURE LOOP
      match_found = find_order(session, head.client_order_id, match_index);
      free_found = free_order_way(open_set_of(session, head.client_order_id), free_index);
      position_found = find_position(head.account, head.instrument, position_index);
      free_position_found =
          free_position_way(position_set_of(head.account, head.instrument), free_position_index);
      position_values(head.account, head.instrument, net, open_buy, open_sell);
      entry = match_found ? st.orders[match_index] : '0;
      delta_quantity = '0;
      delta_notional = '0;
      if (reason == REASON_NONE) begin
        bit check_position, check_credit, exposure_sell;
        if (is_new) begin
          delta_quantity = {96'b0, tail.quantity};
          delta_notional = notional;
        end else if (is_replace && match_found) begin
          bit [127:0] requested_quantity = {96'b0, tail.quantity};
          bit [127:0] live_quantity = {96'b0, entry.live.leaves};
          bit [127:0] live_notional = {32'b0, entry.live.open_notional};
          if (requested_quantity > live_quantity)
            delta_quantity = requested_quantity - live_quantity;
          if (notional > live_notional) delta_notional = notional - live_notional;
        end
        // A replace meets the position checks only with dQ > 0 and the credit checks only with dR
        // > 0.
        check_position = is_new || (is_replace && delta_quantity != '0);
        check_credit   = is_new || (is_replace && delta_notional != '0);
        // A replace moves the exposure of the entry it names, so its side is the entry's.
        exposure_sell  = is_new ? sell : entry.side;

        if (is_new && match_found) reason = REASON_DUPLICATE;
        else if (!is_new && (!match_found || entry.account != head.account ||
                             entry.instrument != head.instrument)) begin
          reason = REASON_UNKNOWN_ORDER;
        end else if (!is_new && entry.cancel_pending) reason = REASON_CANCEL_PENDING;
        else if (is_replace && entry.replace_pending) reason = REASON_REPLACE_PENDING;
        else if (is_new && !free_found) reason = REASON_ORDER_SET_FULL;
        else if (is_new && !position_found && !free_position_found) begin
          reason = REASON_POSITION_SET_FULL;
        end else if (!is_cancel) begin
          longint quantity_step = longint'(delta_quantity[63:0]);
          bit [127:0] credit = {32'b0, account_state.open_notional} +
              {32'b0, account_state.executed_notional} + delta_notional;
          if (check_position && exposure_sell &&
              instrument_row.short_sell_restricted[account_row.account_class] &&
              longint'(open_sell) + quantity_step - net > 0) begin
            reason = REASON_SHORT_SELL_RESTRICTED;
          end else if (check_position && !exposure_sell &&
                       net + longint'(open_buy) + quantity_step > long_limit_of(account_row))
          begin
            reason = REASON_LONG_LIMIT;
          end else if (check_position && exposure_sell &&
                       longint'(open_sell) + quantity_step - net > short_limit_of(account_row))
          begin
            reason = REASON_SHORT_LIMIT;
          end else if (check_credit && credit >= NOTIONAL_RANGE) begin
            reason = REASON_CREDIT_OVERFLOW;
          end else if (check_credit && credit > {32'b0, account_row.credit_limit}) begin
            reason = REASON_CREDIT_LIMIT;
          end else if (session_level < ONE_TOKEN) begin
            reason = REASON_SESSION_RATE;
          end else if (account_level < ONE_TOKEN) begin
            reason = REASON_ACCOUNT_RATE;
          end
        end
      end
      accept = reason == REASON_NONE;

      // The marked entry gives CANCEL_PENDING, and only that reason differs without the mark.
      if (prior != null && reason == REASON_CANCEL_PENDING) begin
        exact = 1'b0;
        open_branch(prior, cancels_before, sequence_number, match_index, {
                    session, head.client_order_id});
      end

      // FIGURES BEFORE
      // A cancel or replace that names its entry shows the entry's side, any other order its own.
      record = '0;
      figure_sell = sell;
      if (!is_new && match_found && entry.account == head.account &&
          entry.instrument == head.instrument)
        figure_sell = entry.side;
      if (reason == REASON_NONE || reason > REASON_UNKNOWN_INSTRUMENT) begin
        record.position_before = worst_case(figure_sell, net, open_buy, open_sell);
        record.credit_before   = credit_used(head.account) [95:0];
      end

      // APPLY
      if (accept && is_new) insert_order(head, tail, unit_notional, notional, free_index);
      else if (accept && is_cancel) begin
        entry.cancel_pending   = 1'b1;
        st.orders[match_index] = entry;
      end else if (accept && is_replace) begin
        bit [127:0] quantity_old = reserve_quantity(entry);
        bit [127:0] notional_old = reserve_notional(entry);
        entry.replace_pending = 1'b1;
        entry.requested.leaves = tail.quantity;
        entry.requested.open_notional = notional[95:0];
        st.orders[match_index] = entry;
        move_exposure(entry.account, entry.instrument, entry.side, longint'(reserve_quantity(entry
                      )) - longint'(quantity_old), notional_old, reserve_notional(entry));
      end

      // BUCKET WRITE-BACK
      if (buckets_used) begin
        bit take = accept && !is_cancel;
        if (session_in_range) begin
          st.session_bucket[session].bucket_level = 48'(session_level - (take ? ONE_TOKEN : '0));
          st.session_bucket[session].bucket_time  = tod;
        end
        if (account_in_range) begin
          account_state = account_state_of(head.account);
          account_state.bucket_level = 48'(account_level - (take ? ONE_TOKEN : '0));
          account_state.bucket_time = tod;
          st.account_state[head.account] = account_state;
        end
      end

      // FIGURES AFTER
      if (reason == REASON_NONE || reason > REASON_UNKNOWN_INSTRUMENT) begin
        position_values(head.account, head.instrument, net, open_buy, open_sell);
        record.position_after = accept ? worst_case(figure_sell, net, open_buy, open_sell) :
            record.position_before;
        record.credit_after = accept ? credit_used(head.account) [95:0] : record.credit_before;
      end

      // VERDICT AND AUDIT
      st.reason_counter[reason[5:0]]++;
      verdict.cycle = t0 + VERDICT_LATENCY;
      verdict.accept = accept;
      verdict.reason = reason;
      verdict.session = head.session;
      verdict.client_order_id = head.client_order_id;
      verdict.sequence_number = sequence_number;
      verdict.exact = exact;
      verdict_q.push_back(verdict);
      verdicts_pushed++;
      if (cp_valid) cp_verdicts++;
      record.kind = AUDIT_VERDICT;
      record.reason = reason;
      record.event_type = head.order_type[3:0];
      record.session = session;
      record.account = head.account;
      record.instrument = head.instrument;
      record.client_order_id = head.client_order_id;
      record.sequence_number = sequence_number;
      record.epoch = epoch_at(config_read) [7:0];
      record.timestamp = tod;
      push_audit(record);

      // INVARIANTS
      if (accept && !is_cancel) begin
        check_accepted_limits(head, tail, notional, sell, is_new, delta_quantity, delta_notional,
                              account_row, instrument_row);
      end
      check_position_ledger(head.account, head.instrument);
    endfunction

    protected function void insert_order(order_beat0_t head, order_beat1_t tail,
                                         bit [127:0] unit_notional, bit [127:0] notional,
                                         int unsigned index);
      order_entry_t entry = '0;
      int unsigned  position_index;
      entry.valid = 1'b1;
      entry.session = head.session[SESSION_INDEX_WIDTH-1:0];
      entry.client_order_id = head.client_order_id;
      entry.account = head.account;
      entry.instrument = head.instrument;
      entry.side = head.side[0];
      entry.live.price = tail.price;
      entry.live.leaves = tail.quantity;
      entry.live.unit_notional = unit_notional[63:0];
      entry.live.open_notional = notional[95:0];
      st.orders[index] = entry;
      st.order_stale.delete(index);
      st.order_invalid.delete(index);
      st.mark_uncertain.delete(index);

      if (!find_position(head.account, head.instrument, position_index)) begin
        position_entry_t position = '0;
        void'(free_position_way(position_set_of(head.account, head.instrument), position_index));
        position.valid = 1'b1;
        position.account = head.account;
        position.instrument = head.instrument;
        st.positions[position_index] = position;
        st.position_stale.delete(position_index);
        st.position_invalid.delete(position_index);
      end
      move_exposure(head.account, head.instrument, entry.side, longint'(tail.quantity), '0,
                    notional);

      // An order that arrived before a kill is still marked by the walk that follows.
      if (covered(entry) && !st.scan_due) mark_entry(index);
    endfunction

    // REPORTS

    // A state-table command is applied at its acceptance, but every report that arrives before the
    // window whose slot it takes is placed ahead of it. Such a report of a WRITE's row is applied
    // to the row as the WRITE found it, and the written image then goes back in. One of a READ's
    // row leaves TABLE_DATA open.
    protected function void report_event(longint unsigned cycle, bit [255:0] beat, bit tlast,
                                         bit [63:0] tod);
      row_store_t written;
      bit ahead = report_ahead_of_command(cycle);

      ahead = ahead && report_meets_command(beat);
      if (ahead && !st.command_is_read) begin
        written = take_row(st, st.command_table, st.command_row, st.command_way);
        put_row(st, st.command_table, st.command_row, st.command_way, st.write_before);
        report_under_write = 1'b1;
      end
      do_report(cycle, beat, tlast, tod);
      report_under_write = 1'b0;
      if (!ahead) return;

      if (st.command_is_read) begin
        foreach (st.table_data_exact[i]) st.table_data_exact[i] = 1'b0;
        return;
      end
      st.write_before = take_row(st, st.command_table, st.command_row, st.command_way);
      put_row(st, st.command_table, st.command_row, st.command_way, written);
      if (st.command_table == TABLE_ACCOUNT_STATE &&
          st.write_before.account.open_notional != written.account.open_notional)
        st.ledger_suspended = 1'b1;
    endfunction

    // Reports take the windows of a waiting command one by one, and the first window without one
    // is its slot.
    protected function bit report_ahead_of_command(longint unsigned cycle);
      longint unsigned window = config_cycle(cycle) - WINDOW_CYCLES;
      if (!st.command_waiting) return 1'b0;
      if (window < st.command_next_window) return 1'b1;
      if (window == st.command_next_window && window < st.command_end_window) begin
        st.command_next_window += WINDOW_CYCLES;
        return 1'b1;
      end
      st.command_waiting = 1'b0;
      return 1'b0;
    endfunction

    // Whether the report can reach the command's row: its open-order set, its position set or its
    // account.
    protected function bit report_meets_command(report_beat_t fields);
      if (st.command_table == TABLE_OPEN_ORDER)
        return fields.session < SESSIONS && open_set_of(
            fields.session[SESSION_INDEX_WIDTH-1:0], fields.client_order_id
        ) == st.command_row;
      if (st.command_table == TABLE_POSITION)
        return position_set_of(fields.account, fields.instrument) == st.command_row;
      return fields.account == st.command_row;
    endfunction

    protected function void do_report(longint unsigned cycle, bit [255:0] beat, bit tlast,
                                      bit [63:0] tod);
      report_beat_t fields = beat;
      bit [SEQUENCE_WIDTH-1:0] sequence_number = st.report_sequence;
      // Reports take the multiplier and epoch at the first phase-0 cycle after arrival, like
      // orders.
      longint unsigned config_read = config_cycle(cycle);
      audit_record_t record = '0;
      int unsigned index;
      bit matched;

      st.report_sequence++;
      st.any_report = 1'b1;
      st.last_report = cycle;
      record.kind = AUDIT_REPORT;
      record.event_type = fields.report_type[3:0];
      record.request = fields.request[3:0];
      record.session = fields.session[SESSION_INDEX_WIDTH-1:0];
      record.account = fields.account;
      record.instrument = fields.instrument;
      record.client_order_id = fields.client_order_id;
      record.sequence_number = sequence_number;
      record.epoch = epoch_at(config_read) [7:0];
      record.timestamp = tod;

      if (!tlast || fields.kind != KIND_REPORT) record.reason = REASON_FRAMING;
      else if (fields.report_type > REPORT_UNSOLICITED || fields.request > ORDER_REPLACE) begin
        record.reason = REASON_BAD_FIELD;
      end
      if (record.reason != REASON_NONE) begin
        st.malformed_counter++;
        push_audit(record);
        return;
      end

      // A session field of 32 or more names no entry.
      matched = fields.session < SESSIONS &&
          find_order(fields.session[SESSION_INDEX_WIDTH-1:0], fields.client_order_id, index);
      if (matched) begin
        matched = st.orders[index].account == fields.account &&
            st.orders[index].instrument == fields.instrument;
      end
      if (!matched) begin
        st.unknown_counter++;
        record.reason = REASON_UNKNOWN_ORDER;
        push_audit(record);
        return;
      end

      st.report_counter[fields.report_type[2:0]]++;
      apply_report(fields, index, config_read, record);
      push_audit(record);
      check_position_ledger(fields.account, fields.instrument);
    endfunction

    // Records are judged only once no outcome is open, so every one is exact.
    protected function void push_audit(audit_record_t record);
      audit_q.push_back(record);
      audit_exact_q.push_back(1'b1);
      audits_pushed++;
      if (cp_valid) cp_audits++;
    endfunction

    protected function void apply_report(report_beat_t fields, int unsigned index,
                                         longint unsigned config_read, inout audit_record_t record);
      order_entry_t entry = st.orders[index];
      instrument_row_t instrument_row = instrument_at(entry.instrument, config_read);
      bit [127:0] multiplier = {104'b0, instrument_row.multiplier};
      bit [127:0] quantity_old = reserve_quantity(entry);
      bit [127:0] notional_old = reserve_notional(entry);
      bit [127:0] quantity_new, notional_new;
      bit close = 1'b0;
      bit rewalk = 1'b0;
      longint net;
      longint unsigned open_buy, open_sell;

      position_values(entry.account, entry.instrument, net, open_buy, open_sell);
      record.position_before = worst_case(entry.side, net, open_buy, open_sell);
      record.credit_before   = credit_used(entry.account) [95:0];

      case (fields.report_type)
        REPORT_ACK, REPORT_REJECT: begin
          if (fields.request == ORDER_REPLACE) begin
            set_live_terms(entry, fields.price, fields.quantity, multiplier);
            entry.replace_pending = 1'b0;
            entry.requested = '0;
            close = fields.quantity == '0;
          end else if (fields.request == ORDER_NEW) begin
            if (fields.report_type == REPORT_ACK) entry.acknowledged = 1'b1;
            else close = 1'b1;
          end else if (fields.report_type == REPORT_REJECT) begin
            // Every cancel reject rearms the walker, because a client cancel pending at the
            // kill kept the entry from being marked.
            entry.cancel_pending = 1'b0;
            if (entry.cancel_requested) begin
              entry.cancel_requested = 1'b0;
              st.mark_uncertain.delete(index);
            end
            rewalk = kill_set_anywhere();
          end
        end
        REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
          apply_fill(entry, fields, multiplier);
          close = entry.live.leaves == '0 && !entry.replace_pending;
        end
        default: close = 1'b1;
      endcase

      // EXPOSURE CHANGE
      quantity_new = close ? '0 : reserve_quantity(entry);
      notional_new = close ? '0 : reserve_notional(entry);
      if (close) begin
        excuse_cancels(entry);
        st.orders.delete(index);
        st.order_stale[index] = 1'b1;
        st.mark_uncertain.delete(index);
      end else begin
        st.orders[index] = entry;
      end
      move_exposure(entry.account, entry.instrument, entry.side,
                    longint'(quantity_new) - longint'(quantity_old), notional_old, notional_new);
      if (rewalk) begin
        if (!relap_known || call_cycle > relap_cycle) relap_cycle = call_cycle;
        relap_known = 1'b1;
        grant_lap(1'b0, config_cycle(call_cycle) - 1 + REJECT_REARM_DELAY);
        // Under a waiting WRITE the scan is left to the next call, so that it meets the written row.
        if (!st.scan_due && report_under_write) begin
          st.scan_due = 1'b1;
          st.scan_at  = call_cycle;
        end else if (!st.scan_due) begin
          walker_scan();
        end
      end

      position_values(entry.account, entry.instrument, net, open_buy, open_sell);
      record.position_after = worst_case(entry.side, net, open_buy, open_sell);
      record.credit_after   = credit_used(entry.account) [95:0];
    endfunction

    protected function void set_live_terms(inout order_entry_t entry, bit [PRICE_WIDTH-1:0] price,
                                           bit [31:0] quantity, bit [127:0] multiplier);
      bit [127:0] unit_notional = magnitude(price) * multiplier;
      entry.live.price = price;
      entry.live.leaves = quantity;
      entry.live.unit_notional = unit_notional[63:0];
      entry.live.open_notional = 96'({96'b0, quantity} * unit_notional);
    endfunction

    protected function void apply_fill(inout order_entry_t entry, report_beat_t fields,
                                       bit [127:0] multiplier);
      bit [127:0] fill = {96'b0, fields.quantity};
      bit [127:0] leaves = {96'b0, entry.live.leaves};
      account_state_t state = account_state_of(entry.account);
      int unsigned position_index;
      bit [127:0] executed;
      bit [31:0] position_key = {entry.account, entry.instrument};

      // position and executed notional
      if (find_position(entry.account, entry.instrument, position_index)) begin
        position_entry_t position = st.positions[position_index];
        longint net = longint'($signed(position.net));
        longint moved = entry.side ? net - longint'(fill) : net + longint'(fill);
        position.net = 48'(limit_net(moved));
        st.positions[position_index] = position;
        // The ledger takes the step the net made, so a saturated fill leaves the two equal.
        if (!st.fill_net.exists(position_key)) st.fill_net[position_key] = 0;
        st.fill_net[position_key] += limit_net(moved) - net;
      end else begin
        count_error("fill without a position entry");
        if (!st.fill_net.exists(position_key)) st.fill_net[position_key] = 0;
        st.fill_net[position_key] += entry.side ? -longint'(fill) : longint'(fill);
      end
      executed = {32'b0, state.executed_notional} + fill * magnitude(fields.price) * multiplier;
      state.executed_notional = saturate_notional(executed) [95:0];
      st.account_state[entry.account] = state;

      // live terms
      if (fill > leaves) st.overfill_counter++;
      if (fill >= leaves) begin
        entry.live.leaves = '0;
        entry.live.open_notional = '0;
      end else begin
        entry.live.leaves = entry.live.leaves - fields.quantity;
        entry.live.open_notional =
            96'({32'b0, entry.live.open_notional} - fill * {64'b0, entry.live.unit_notional});
      end
    endfunction

    // REFERENCE PRICES

    protected function void do_ref_price(longint unsigned cycle, bit [127:0] beat, bit [63:0] tod);
      ref_beat_t fields = beat;
      feed_update_t update;
      if (fields.kind != KIND_REF_PRICE || fields.instrument >= INSTRUMENTS) return;
      update.cycle = cycle;
      update.instrument = fields.instrument;
      update.row.valid = !fields.flags[REF_FLAG_CLEAR];
      update.row.price = fields.price;
      update.row.stamp = tod;
      st.feed_pending.push_back(update);
    endfunction

    // KILL AND WALKER

    protected function bit pin_high_now();
      return st.pin_rise_seen && !(st.pin_fall_seen && st.pin_fall >= st.pin_rise);
    endfunction

    protected function bit pin_sync_high(longint unsigned cycle);
      // The pin counts as high from a rise until a fall is reported.
      if (!st.pin_rise_seen || cycle < st.pin_rise + KILL_PIN_DELAY) return 1'b0;
      if (st.pin_fall_seen && st.pin_fall >= st.pin_rise && cycle >= st.pin_fall + KILL_PIN_DELAY)
      begin
        return 1'b0;
      end
      return 1'b1;
    endfunction

    protected function void do_pin_rise(longint unsigned cycle);
      timed_change_t change;
      st.pin_rise_seen = 1'b1;
      st.pin_rise = cycle;
      change.effective = cycle + KILL_PIN_DELAY;
      change.kind = CHANGE_GLOBAL;
      change.index = 0;
      change.value = 32'd1;
      st.changes.push_back(change);
      if (!replaying) kill_history.push_back(change);
      announce_global(1'b1, cycle + KILL_PIN_DELAY);
    endfunction

    protected function void do_pin_fall(longint unsigned cycle);
      st.pin_fall_seen = 1'b1;
      st.pin_fall = cycle;
    endfunction

    protected function void push_change(longint unsigned effective, change_kind_e kind,
                                        int unsigned index, bit [31:0] value);
      timed_change_t change;
      change.effective = effective;
      change.kind = kind;
      change.index = index;
      change.value = value;
      st.changes.push_back(change);
      if (kind != CHANGE_ENABLE && !replaying) kill_history.push_back(change);
    endfunction

    // Whether a kill bit covering the scope is set in `cycle`, from every kill change made so far.
    protected function bit scope_killed(bit [SESSION_INDEX_WIDTH-1:0] session, int unsigned account,
                                        longint unsigned cycle);
      bit killed[3] = '{1'b0, 1'b0, 1'b0};  // global, session, account
      longint unsigned since[3] = '{0, 0, 0};
      foreach (kill_history[i]) begin
        timed_change_t change = kill_history[i];
        int level;
        bit value;
        if (change.effective > cycle) continue;
        case (change.kind)
          CHANGE_GLOBAL: begin
            level = 0;
            value = change.value[0];
          end
          CHANGE_SESSION: begin
            level = 1;
            value = change.value[session];
          end
          default: begin
            if (change.index != account) continue;
            level = 2;
            value = change.value[0];
          end
        endcase
        if (change.effective >= since[level]) begin
          killed[level] = value;
          since[level]  = change.effective;
        end
      end
      return killed[0] || killed[1] || killed[2];
    endfunction

    protected function void announce_global(bit value, longint unsigned effective);
      bit old = st.walk_global;
      st.walk_global = value;
      walker_edge(old, value, effective);
    endfunction

    protected function void announce_session(int unsigned session, bit value,
                                             longint unsigned effective);
      bit old = st.walk_session[session];
      st.walk_session[session] = value;
      walker_edge(old, value, effective);
    endfunction

    protected function void announce_account(int unsigned account, bit value,
                                             longint unsigned effective);
      bit old = st.walk_account.exists(account);
      if (value) st.walk_account[account] = 1'b1;
      else st.walk_account.delete(account);
      walker_edge(old, value, effective);
    endfunction

    // Orders that arrived before the kill is in force apply before any visit of its walk, so its
    // marks are taken once the model has applied them, in the cycle the kill takes effect.
    protected function void walker_edge(bit old, bit value, longint unsigned effective);
      if (!old && value) begin
        if (!replaying) kill_rises.push_back(effective);
        st.any_kill = 1'b1;
        grant_lap(1'b0, effective - 1, 1'b1);
        if (!st.scan_due || effective < st.scan_at) st.scan_at = effective;
        st.scan_due = 1'b1;
      end else if (old && !value) begin
        walker_clear(effective);
      end
    endfunction

    // Gate cancels and the final checks come after the kill is in force, so the marks are due.
    protected function void scan_now();
      if (!st.scan_due) return;
      st.scan_due = 1'b0;
      walker_scan();
    endfunction

    // A walk started from idle begins at set 0. A kill or cancel reject during it grants one more
    // pass through set 0, to the visits launched from cycle `from` on.
    protected function void grant_lap(bit write, longint unsigned from, bit kill = 1'b0);
      if (st.walk_running) begin
        st.walk_laps++;
        if (!replaying) begin
          lap_grant_t grant;
          grant.generation = st.walk_generation;
          grant.number = this_call();
          grant.write = write;
          grant.accepted = call_cycle;
          grant.known = !write;
          grant.cycle = from;
          lap_grants.push_back(grant);
        end
      end else begin
        st.walk_running = 1'b1;
        st.walk_generation++;
        st.walk_laps = 0;
        st.walk_from_kill = kill;
        st.walk_rise = from;
      end
      st.last_walk_start = call_cycle;
    endfunction

    protected function bit covered(order_entry_t entry);
      return st.walk_global || st.walk_session[entry.session] ||
          st.walk_account.exists(entry.account);
    endfunction

    // The walker's marks are taken at once, since their timing is free and only their set is
    // checked.
    // An open mark met by a new kill is settled, because the new lap marks the entry if the old
    // walk did not, and either way exactly one cancel follows the ones due before it. An entry
    // whose WRITE still waits for its slot is marked once after the WRITE whichever comes first,
    // because the WRITE rearms the walk if the kill is in force by then.
    protected function void walker_scan();
      foreach (st.orders[index]) begin
        order_entry_t entry = st.orders[index];
        cancel_key_t  key = {entry.session, entry.client_order_id};
        if (!covered(entry)) continue;
        if (!entry.cancel_requested && !entry.cancel_pending) begin
          if (write_pending(index)) begin
            mark_written(index, 1'b1, old_row_markable(index));
            doubt_write(index, access_call);
          end else begin
            mark_entry(index);
          end
        end else if (st.mark_uncertain.exists(index) && !write_pending(index)) begin
          if (cancel_set.exists(key) && write_doubted(key)) begin
            rekill_doubted(index, key);
          end else if (cancel_set.exists(key)) begin
            cancel_set[key].allowed  = st.mark_uncertain[index] + 1;
            cancel_set[key].required = st.mark_uncertain[index] + 1;
          end
          st.mark_uncertain.delete(index);
        end
      end
    endfunction

    protected function void mark_entry(int unsigned index);
      order_entry_t entry = st.orders[index];
      cancel_key_t  key = {entry.session, entry.client_order_id};
      gate_cancel_t expected;
      entry.cancel_requested = 1'b1;
      entry.cancel_pending = 1'b1;
      st.orders[index] = entry;
      st.marked_in[index] = st.walk_generation;
      st.walker_counter++;

      if (cancel_set.exists(key)) begin
        expected = cancel_set[key];
      end else begin
        expected.allowed  = 0;
        expected.required = 0;
      end
      expected.beat0 = '0;
      expected.beat0[7:0] = KIND_ORDER;
      expected.beat0[15:8] = ORDER_CANCEL;
      expected.beat0[23:16] = {7'b0, entry.side};
      expected.beat0[31:24] = {3'b0, entry.session};
      expected.beat0[47:32] = entry.account;
      expected.beat0[63:48] = entry.instrument;
      expected.beat0[127:64] = entry.client_order_id;
      expected.audit = '0;
      expected.audit.kind = AUDIT_CANCEL;
      expected.audit.event_type = 4'd1;
      expected.audit.session = entry.session;
      expected.audit.account = entry.account;
      expected.audit.instrument = entry.instrument;
      expected.audit.client_order_id = entry.client_order_id;
      expected.audit.epoch = st.epoch[7:0];
      expected.allowed++;
      expected.required = seen_count(key) + 1;
      cancel_set[key]   = expected;
    endfunction

    // Entries of a cleared scope may or may not have been marked yet. A walk whose visit windows
    // are known decides each of them from the cycle of its set's visit.
    protected function void walker_clear(longint unsigned effective);
      longint unsigned first_end;
      bit timed = visits_timed(first_end);
      foreach (st.orders[index]) begin
        order_entry_t entry = st.orders[index];
        cancel_key_t  key = {entry.session, entry.client_order_id};
        if (!entry.cancel_requested || covered(entry) || !cancel_set.exists(key)) continue;
        if (seen_count(key) >= cancel_set[key].allowed) continue;
        if (timed && st.marked_in.exists(index) && st.marked_in[index] == st.walk_generation) begin
          longint unsigned visit = first_end + WINDOW_CYCLES * longint'(index / WAYS);
          if (visit + VISIT_KILL_READ < effective) continue;
          entry.cancel_requested = 1'b0;
          entry.cancel_pending = 1'b0;
          st.orders[index] = entry;
          cancel_set[key].allowed--;
          if (cancel_set[key].required > cancel_set[key].allowed)
            cancel_set[key].required = cancel_set[key].allowed;
          continue;
        end
        st.mark_uncertain[index] = seen_count(key);
        cancel_set[key].required = seen_count(key);
      end
    endfunction

    // A walk started from idle by a kill, with no later kill or rearm, no open mark, at most one
    // entry to mark per set, egress ready and no report, order or table command since, launches a
    // visit of set s in the s-th window ending after the later of the bit's rise and the end of
    // init. `first_end` is the last cycle of the first of these windows.
    protected function bit visits_timed(output longint unsigned first_end);
      int unsigned marks[int unsigned];
      longint unsigned start;
      first_end = 0;
      if (!st.walk_running || st.walk_laps != 0 || !st.walk_from_kill || !st.open_known) return 1'b0;
      if (st.mark_uncertain.size() != 0 || st.scan_due || access_open) return 1'b0;
      start = st.walk_rise > st.open_cycle - 1 ? st.walk_rise : st.open_cycle - 1;
      first_end = start + 1;
      while ((first_end - st.open_cycle) % WINDOW_CYCLES != WINDOW_CYCLES - 1) first_end++;
      if (st.any_report && st.last_report + WINDOW_CYCLES > first_end) return 1'b0;
      if (st.any_order && st.last_order >= st.walk_rise) return 1'b0;
      if (st.any_table_command && st.last_table_command +
          WINDOW_CYCLES * (ACCESS_WAIT_WINDOWS + 2) >= st.walk_rise)
        return 1'b0;
      if (any_egress_stall && last_egress_stall >= st.walk_rise) return 1'b0;
      foreach (st.orders[index]) begin
        if (!st.orders[index].cancel_requested || !st.marked_in.exists(index) ||
            st.marked_in[index] != st.walk_generation)
          continue;
        if (marks.exists(index / WAYS)) return 1'b0;
        marks[index/WAYS] = 1;
      end
      return 1'b1;
    endfunction

    // An accepted WRITE of an open order starts another lap while any kill bit is set, so the entry
    // it leaves unmarked in a killed scope is marked once more. The count is exact when every
    // cancel due before the WRITE has been seen, because the visits that made them came before its
    // slot. A mark still unseen may come from a visit after the slot, which then marks the written
    // row, and the lap finds nothing left, so one cancel fewer is allowed. The count is kept for
    // replays, which see later gate cancels.
    protected function void rearm_by_write(int unsigned slot);
      longint unsigned number = this_call();
      bit running = st.walk_running;
      longint unsigned walk_start = st.last_walk_start;
      bit relap_was_known = relap_known;
      longint unsigned relap_was = relap_cycle;
      grant_lap(1'b1, 0);

      // The lap begins at the slot, up to the last of the command's windows.
      if (st.last_walk_start < call_cycle + WINDOW_CYCLES * (ACCESS_WAIT_WINDOWS + 1))
        st.last_walk_start = call_cycle + WINDOW_CYCLES * (ACCESS_WAIT_WINDOWS + 1);
      if (!relap_known || call_cycle > relap_cycle) relap_cycle = call_cycle;
      relap_known = 1'b1;
      if (!replaying && access_open) begin
        access_rearms = 1'b1;
        access_lap = 1'b1;
        access_lap_generation = st.walk_generation;
        access_lap_walk_start_before = walk_start;
        access_lap_walk_start = st.last_walk_start;
        access_relap_known_before = relap_was_known;
        access_relap_before = relap_was;
        access_relap = relap_cycle;
      end

      if (st.orders.exists(
              slot
          ) && covered(
              st.orders[slot]
          ) && !st.orders[slot].cancel_requested && !st.orders[slot].cancel_pending) begin
        order_entry_t entry = st.orders[slot];
        cancel_key_t  key = {entry.session, entry.client_order_id};
        if (!replaying || !rearm_required.exists(number)) begin
          int unsigned required = cancel_set.exists(key) ? cancel_set[key].required : 0;
          rearm_required[number] = seen_count(key) >= required ? seen_count(key) + 1 : required;
        end
        mark_written(slot, 1'b0, old_row_markable(slot));
        cancel_set[key].required = rearm_required[number];
        doubt_write(slot, number);
      end
      if (!st.scan_due) walker_scan();
    endfunction

    // WRITE AND VISIT ORDER
    // A WRITE that leaves its entry with one cancel allowed beyond those required waits on the
    // entry's first gate cancel after it. A visit before the WRITE's slot made that cancel when the
    // slot is later than the visit's, and the lap after the WRITE then marks the entry once more.
    // Otherwise that cancel is the only one. A decision is kept for replays by the WRITE's call.
    protected function void doubt_write(int unsigned slot, longint unsigned number);
      order_entry_t entry = st.orders[slot];
      cancel_key_t  key = {entry.session, entry.client_order_id};
      write_doubt_t doubt;
      if (!cancel_set.exists(key) || cancel_set[key].allowed != cancel_set[key].required + 1)
        return;
      if (write_visit_before.exists(number)) begin
        if (write_visit_before[number]) cancel_set[key].required++;
        else cancel_set[key].allowed--;
        return;
      end
      if (replaying || write_doubted(key)) return;
      doubt.key = key;
      doubt.slot = slot;
      doubt.number = number;
      doubt.base = seen_count(key);
      doubt.allowed = cancel_set[key].allowed;
      doubt.required = cancel_set[key].required;
      doubt.slot_known = 1'b0;
      doubt.slot_cycle = 0;
      doubt.cancel_known = 1'b0;
      doubt.cancel_sequence = '0;
      doubt.rekilled = 1'b0;
      write_doubts.push_back(doubt);
    endfunction

    // A new kill meets the open mark of an entry whose WRITE still waits on its first cancel. The
    // row the WRITE left is marked exactly once, by the lap of the WRITE before the clear or by the
    // lap of the new kill, and a visit before the WRITE's slot adds one cancel more. The doubt then
    // settles that cancel like any other.
    protected function void rekill_doubted(int unsigned index, cancel_key_t key);
      int position = -1;
      int unsigned seen = st.mark_uncertain[index];
      foreach (write_doubts[i]) if (write_doubts[i].key == key) position = i;
      cancel_set[key].allowed = write_doubts[position].base + 2;
      cancel_set[key].required = seen > write_doubts[position].base + 1 ?
          seen : write_doubts[position].base + 1;
      write_doubts[position].rekilled = 1'b1;
    endfunction

    protected function bit write_doubted(cancel_key_t key);
      foreach (write_doubts[i]) if (write_doubts[i].key == key) return 1'b1;
      return 1'b0;
    endfunction

    // Whether `number` comes before `next` in sequence order, modulo 2^32.
    protected function bit sequence_behind(bit [SEQUENCE_WIDTH-1:0] number,
                                           bit [SEQUENCE_WIDTH-1:0] next);
      bit [SEQUENCE_WIDTH-1:0] distance = number - next;
      return distance[SEQUENCE_WIDTH-1];
    endfunction

    // Decides every WRITE whose slot and first cancel's visit are both known.
    protected function string settle_write_doubts();
      string complaint = "";
      for (int i = int'(write_doubts.size()) - 1; i >= 0; i--) begin
        write_doubt_t doubt = write_doubts[i];
        longint unsigned visit;
        if (!doubt.slot_known || !doubt.cancel_known) continue;
        if (!visit_of_cancel.exists(doubt.cancel_sequence)) continue;
        visit = visit_of_cancel[doubt.cancel_sequence];
        if (visit == doubt.slot_cycle)
          complaint = $sformatf(
              "gate cancel %0d from a visit in cycle %0d, the report slot of a WRITE",
              doubt.cancel_sequence,
              visit
          );
        else decide_write(doubt, visit < doubt.slot_cycle);
        write_doubts.delete(i);
      end
      begin
        bit [SEQUENCE_WIDTH-1:0] spent[$];
        foreach (visit_of_cancel[number]) begin
          bit waited = 1'b0;
          foreach (write_doubts[i])
          if (write_doubts[i].cancel_known && write_doubts[i].cancel_sequence == number)
            waited = 1'b1;
          if (!waited && sequence_behind(number, gate_cancel_next)) spent.push_back(number);
        end
        foreach (spent[i]) visit_of_cancel.delete(spent[i]);
      end
      return complaint;
    endfunction

    protected function void decide_write(write_doubt_t doubt, bit visit_first);
      write_visit_before[doubt.number] = visit_first;
      adjust_written(st, cancel_set, doubt, visit_first);
      if (doubt.rekilled && cancel_set.exists(doubt.key) &&
          seen_count(doubt.key) > cancel_set[doubt.key].allowed)
        count_error($sformatf(
                    "session %0d id %016h had %0d gate cancels, but its WRITE and a new kill allow %0d",
                    doubt.key[COID_WIDTH+:SESSION_INDEX_WIDTH],
                    doubt.key[COID_WIDTH-1:0],
                    seen_count(doubt.key),
                    cancel_set[doubt.key].allowed
                    ));
      foreach (branches[i]) begin
        if (branches[i].first_call > doubt.number)
          adjust_written(branches[i].state, branches[i].cancel_set, doubt, visit_first);
      end
      if (cp_valid && cp_first_call > doubt.number)
        adjust_written(cp_state, cp_cancel_set, doubt, visit_first);

      // A first cancel from a visit after the slot marked the written row, so a mark that a clear
      // left open was made.
      if (!visit_first && st.mark_uncertain.exists(doubt.slot) && st.orders.exists(doubt.slot) &&
          {st.orders[doubt.slot].session, st.orders[doubt.slot].client_order_id} == doubt.key)
        keep_mark(doubt.slot, doubt.key);
    endfunction

    // Counts changed since the WRITE by a close or a cancel reject are left as they are. After a
    // clear, a cancel before the slot joins those due before the open mark, and a new kill leaves
    // the counts that rekill_doubted set.
    protected function void adjust_written(erd_model_state state, ref cancel_table_t cancels,
                                           input write_doubt_t doubt, input bit visit_first);
      order_entry_t entry;
      if (!state.orders.exists(doubt.slot) || !cancels.exists(doubt.key)) return;
      entry = state.orders[doubt.slot];
      if ({entry.session, entry.client_order_id} != doubt.key) return;
      if (state.mark_uncertain.exists(doubt.slot)) begin
        if (visit_first && state.mark_uncertain[doubt.slot] < doubt.base + 1)
          state.mark_uncertain[doubt.slot] = doubt.base + 1;
        else if (!visit_first && cancels[doubt.key].allowed == doubt.allowed)
          cancels[doubt.key].allowed--;
        return;
      end
      if (doubt.rekilled) begin
        if (visit_first && cancels[doubt.key].required < doubt.base + 2)
          cancels[doubt.key].required = doubt.base + 2;
        else if (!visit_first && cancels[doubt.key].allowed > doubt.base + 1)
          cancels[doubt.key].allowed = doubt.base + 1;
        return;
      end
      if (cancels[doubt.key].allowed != doubt.allowed || cancels[doubt.key].required != doubt.required)
        return;
      if (visit_first) cancels[doubt.key].required++;
      else cancels[doubt.key].allowed--;
    endfunction

    // Marks the entry a WRITE left unmarked with one cancel more than were due before it, or seen
    // if more were. A further cancel is allowed when a visit may have marked the row before the
    // WRITE replaced it.
    protected function void mark_written(int unsigned slot, bit exact, bit extra);
      order_entry_t entry = st.orders[slot];
      cancel_key_t key = {entry.session, entry.client_order_id};
      bit existed = cancel_set.exists(key);
      int unsigned allowed = existed ? cancel_set[key].allowed : 0;
      int unsigned required = existed ? cancel_set[key].required : 0;
      if (write_pending(slot) && !access_marked) begin
        access_marked = 1'b1;
        access_mark_key = key;
        access_mark_existed = existed;
        if (existed) access_mark_before = cancel_set[key];
      end
      mark_entry(slot);
      cancel_set[key].allowed = allowed + 1 + int'(extra);
      cancel_set[key].required = exact ?
          (seen_count(key) > required ? seen_count(key) : required) + 1 : required;
      if (write_pending(slot)) begin
        row_image_t care;
        access_written = state_image(st, TABLE_OPEN_ORDER, slot / WAYS, slot % WAYS, care);
      end
    endfunction

    // Whether a visit could have marked the row that a pending WRITE replaced, with the same key.
    protected function bit old_row_markable(int unsigned slot);
      order_entry_t entry;
      if (!write_pending(slot) || !access_before.orders.exists(slot)) return 1'b0;
      entry = access_before.orders[slot];
      return {entry.session, entry.client_order_id} ==
          {st.orders[slot].session, st.orders[slot].client_order_id} && covered(
          entry
      ) && !entry.cancel_requested && !entry.cancel_pending;
    endfunction

    protected function void excuse_cancels(order_entry_t entry);
      cancel_key_t key = {entry.session, entry.client_order_id};
      if (!cancel_set.exists(key)) return;
      if (cancel_set[key].required > seen_count(key)) cancel_set[key].required = seen_count(key);
    endfunction

    // REGISTER WRITES

    protected function bit [1:0] do_write(longint unsigned cycle, bit [11:0] address,
                                          bit [31:0] data);
      bit [11:0] word = {address[11:2], 2'b00};
      bit [31:0] previous;
      bit [31:0] previous_care;
      do_read(cycle, word, previous, previous_care);
      st.register_before[word] = previous;
      st.register_before_care[word] = previous_care;
      last_write_exact = 1'b1;
      st.register_write[word] = cycle;

      if (word == REG_CONTROL) begin
        st.control_enable = data[CONTROL_ENABLE];
        // The enable bit reaches orders like a kill bit (t0 >= tw + 1).
        push_change(cycle + KILL_WRITE_DELAY, CHANGE_ENABLE, 0, data);
      end else if (word == REG_COMMIT) begin
        if (data[0]) return commit_request(cycle);
      end else if (word == REG_KILL_GLOBAL) begin
        bit value = data[0] || pin_sync_high(cycle + KILL_WRITE_DELAY);
        push_change(cycle + KILL_WRITE_DELAY, CHANGE_GLOBAL, 0, {31'b0, value});
        announce_global(value, cycle + KILL_WRITE_DELAY);
      end else if (word == REG_KILL_SESSION) begin
        push_change(cycle + KILL_WRITE_DELAY, CHANGE_SESSION, 0, data);
        for (int unsigned session = 0; session < SESSIONS; session++) begin
          announce_session(session, data[session], cycle + KILL_WRITE_DELAY);
        end
      end else if (word == REG_KILL_ACCOUNT_INDEX) begin
        // Only bits 15:0 are stored
        st.kill_account_index = {16'b0, data[15:0]};
      end else if (word == REG_KILL_ACCOUNT) begin
        if (st.kill_account_index < ACCOUNTS) begin
          push_change(cycle + KILL_WRITE_DELAY, CHANGE_ACCOUNT, st.kill_account_index, data);
          announce_account(st.kill_account_index, data[0], cycle + KILL_WRITE_DELAY);
        end
      end else if (word == REG_REF_MAX_AGE_LO) begin
        st.shadow_max_age[31:0] = data;
      end else if (word == REG_REF_MAX_AGE_HI) begin
        st.shadow_max_age[63:32] = data;
      end else if (word == REG_TABLE_SELECT) begin
        st.table_select = {29'b0, data[2:0]};
      end else if (word == REG_TABLE_ROW) begin
        st.table_row = {6'b0, data[TABLE_ROW_WAY+WAY_WIDTH-1:0]};
      end else if (word == REG_TABLE_COMMAND) begin
        st.error_before_command = st.table_error;
        st.error_before_exact = st.table_error_exact;
        st.data_before_command = st.table_data;
        st.data_before_exact = st.table_data_exact;
        return table_command(cycle, {28'b0, data[3:0]});
      end else if (word >= REG_TABLE_DATA && word < REG_TABLE_DATA + 4 * TABLE_DATA_WORDS) begin
        int unsigned index = (word - REG_TABLE_DATA) / 4;
        st.table_data[index] = data;
        st.table_data_exact[index] = 1'b1;
        // The last command was answered before this write, so it holds either way.
        st.data_before_command[index] = data;
        st.data_before_exact[index] = 1'b1;
      end else if (word >= REG_SESSION_CONFIG && word < REG_SESSION_CONFIG + SESSIONS *
                   SESSION_CONFIG_STRIDE) begin
        int unsigned session = (word - REG_SESSION_CONFIG) / SESSION_CONFIG_STRIDE;
        int unsigned offset = (word - REG_SESSION_CONFIG) % SESSION_CONFIG_STRIDE;
        if (offset == SESSION_CONFIG_ENABLE) st.shadow_session[session].enabled = data[0];
        else if (offset == SESSION_CONFIG_RATE) st.shadow_session[session].rate = data;
        else if (offset == SESSION_CONFIG_BURST) st.shadow_session[session].burst = data[15:0];
      end
      return RESP_OKAY;
    endfunction

    // The bank and shadow copies are taken when the COMMIT is accepted, and later writes belong to
    // the next epoch.
    protected function erd_model_commit make_commit(longint unsigned cycle);
      erd_model_commit commit = new();
      commit.accepted = cycle;
      // The commit is in force from the first phase-0 cycle at or after cycle + 2.
      commit.boundary = config_cycle(cycle + 1);
      commit.bank = st.open_bank;
      commit.session = st.shadow_session;
      commit.max_age = st.shadow_max_age;
      return commit;
    endfunction

    protected function bit [1:0] commit_request(longint unsigned cycle);
      drain_e drain = drain_state(cycle);
      if (!st.init_done || drain == DRAIN_BUSY) begin
        st.table_error_exact = 1'b0;
        st.commit_refused_since_command = 1'b1;
        return RESP_SLVERR;
      end
      // Between the drain's certain end and its bound the model assumes it has finished.
      if (drain == DRAIN_UNKNOWN) last_write_exact = 1'b0;
      if (!replaying && cp_valid && cycle < cp_max_config) rollback(cycle, make_commit(cycle));
      for (int i = 0; i < st.foreknown.size(); i++) begin
        if (st.foreknown[i].accepted == cycle) begin
          st.foreknown.delete(i);
          break;
        end
      end
      st.register_write[REG_COMMIT] = cycle;
      st.pending.push_back(make_commit(cycle));
      st.open_bank.delete();
      return RESP_OKAY;
    endfunction

    // TABLE COMMANDS

    protected function row_image_t table_data_image();
      row_image_t image;
      foreach (st.table_data[i]) image[32*i+:32] = st.table_data[i];
      return image;
    endfunction

    protected function bit [1:0] table_command(longint unsigned cycle, bit [31:0] command);
      int unsigned table_id = st.table_select;
      int unsigned row = st.table_row[TABLE_ROW_WAY-1:0];
      int unsigned way = st.table_row[TABLE_ROW_WAY+:WAY_WIDTH];
      bit refused = 1'b0;
      bit defined = 1'b1;

      st.any_table_command = 1'b1;
      st.last_table_command = cycle;
      st.commit_refused_since_command = 1'b0;
      if (replaying && refused_calls.exists(current_call.number)) begin
        st.table_error = 1'b1;
        st.table_error_exact = 1'b1;
        return RESP_SLVERR;
      end
      if (command != COMMAND_READ && command != COMMAND_WRITE && command != COMMAND_STAGE) begin
        refused = 1'b1;
        defined = 1'b0;
      end else if (!st.init_done) begin
        refused = 1'b1;
      end else if (st.table_select >= TABLE_COUNT) begin
        refused = 1'b1;
        defined = 1'b0;
      end else if (row >= table_depth(table_id)) begin
        refused = 1'b1;
      end else if (command == COMMAND_READ) begin
        if (table_id >= TABLE_OPEN_ORDER) open_access(cycle, 1'b1, table_id, row, way);
        table_read(cycle, table_id, row, way);
        if (table_id >= TABLE_OPEN_ORDER) hold_command(cycle, 1'b1, table_id, row, way);
      end else if (command == COMMAND_WRITE) begin
        row_store_t found = take_row(st, table_id, row, way);
        if (table_id >= TABLE_OPEN_ORDER && !st.control_enable) begin
          open_access(cycle, 1'b0, table_id, row, way);
        end
        refused = !table_write(cycle, table_id, row, way);
        if (table_id >= TABLE_OPEN_ORDER && !refused) begin
          row_image_t care;
          access_written = state_image(st, table_id, row, way, care);
          hold_command(cycle, 1'b0, table_id, row, way);
          st.write_before = found;
          st.write_saved = 1'b1;
          st.write_saved_call = this_call();
        end
      end else if (table_id >= TABLE_REF_PRICE) begin
        // Staging is for the instrument and account tables only.
        refused = 1'b1;
      end else begin
        refused = !table_stage(table_id, row);
      end
      // Undefined commands and table ids are refused. TABLE_STATUS.error follows table commands
      // only.
      if (!defined) last_write_exact = 1'b0;
      st.table_error = refused;
      st.table_error_exact = defined;
      return refused ? RESP_SLVERR : RESP_OKAY;
    endfunction

    protected function void table_read(longint unsigned cycle, int unsigned table_id,
                                       int unsigned row, int unsigned way);
      row_image_t image = '0;
      bit exact = 1'b1;
      bank_key_t key = key_of(table_id, row);
      int unsigned slot = row * WAYS + way;
      longint unsigned written;

      if (table_id <= TABLE_REF_PRICE) begin
        bit found = 1'b0;
        if (st.open_bank.exists(key)) begin
          image = st.open_bank[key];
          found = 1'b1;
        end
        for (int i = st.foreknown.size() - 1; i >= 0 && !found; i--) begin
          if (st.foreknown[i].bank.exists(key)) begin
            image = st.foreknown[i].bank[key];
            found = 1'b1;
          end
        end
        for (int i = st.pending.size() - 1; i >= 0 && !found; i--) begin
          if (st.pending[i].bank.exists(key)) begin
            image = st.pending[i].bank[key];
            found = 1'b1;
          end
        end
        if (!found && table_id == TABLE_REF_PRICE) begin
          bit from_feed;
          ref_row_t reference_row = ref_at(row[15:0], cycle, cycle, from_feed);
          image = '0;
          image[REF_ROW_BITS-1:0] = reference_row;
          // A cleared feed row has valid 0, and what the gate keeps in its other fields is open.
          if (from_feed && !reference_row.valid) exact = 1'b0;
        end else if (!found) begin
          image = config_row(key, cycle, written);
        end
      end else if (table_id == TABLE_OPEN_ORDER) begin
        if (st.orders.exists(slot)) image[ORDER_ENTRY_BITS-1:0] = st.orders[slot];
        else if (st.order_invalid.exists(slot)) image = st.order_invalid[slot];
        else if (st.order_stale.exists(slot)) exact = 1'b0;
        // Walker marks land at a free time, so a marked entry may not be marked yet.
        if (st.orders.exists(
                slot
            ) && st.orders[slot].cancel_requested && (covered(
                st.orders[slot]
            ) || st.mark_uncertain.exists(
                slot
            ))) begin
          exact = 1'b0;
        end
      end else if (table_id == TABLE_POSITION) begin
        if (st.positions.exists(slot)) image[POSITION_ENTRY_BITS-1:0] = st.positions[slot];
        else if (st.position_invalid.exists(slot)) image = st.position_invalid[slot];
        else if (st.position_stale.exists(slot)) exact = 1'b0;
      end else begin
        image[ACCOUNT_STATE_BITS-1:0] = account_state_of(row[15:0]);
      end

      // A state access takes a free report slot, so traffic around it leaves its place open.
      if (table_id >= TABLE_OPEN_ORDER && traffic_near(cycle)) exact = 1'b0;
      image &= row_mask(row_bits(table_id));
      foreach (st.table_data[i]) begin
        st.table_data[i] = image[32*i+:32];
        st.table_data_exact[i] = exact;
      end
    endfunction

    protected function bit table_write(longint unsigned cycle, int unsigned table_id,
                                       int unsigned row, int unsigned way);
      row_image_t  image = table_data_image() & row_mask(row_bits(table_id));
      bank_key_t   key = key_of(table_id, row);
      int unsigned slot = row * WAYS + way;

      // Permission follows the CONTROL register itself, not the copy orders see.
      if (st.control_enable) return 1'b0;
      if (table_id <= TABLE_REF_PRICE) begin
        drain_e drain = drain_state(cycle);
        if (drain == DRAIN_BUSY) return 1'b0;
        if (drain == DRAIN_UNKNOWN) last_write_exact = 1'b0;
        // The drain has finished, so the written row replaces what the active bank held.
        st.config_table[key] = image;
        st.config_time[key]  = cycle;
        st.active_bank.delete(key);
        return 1'b1;
      end

      // State rows written directly break the ledger, so the position invariant stops here. An
      // account state row that keeps its open notional leaves the ledger whole.
      if (table_id != TABLE_ACCOUNT_STATE) begin
        st.ledger_suspended = 1'b1;
      end else begin
        account_state_t written = image[ACCOUNT_STATE_BITS-1:0];
        if (written.open_notional != account_state_of(row[15:0]).open_notional)
          st.ledger_suspended = 1'b1;
      end
      if (table_id == TABLE_OPEN_ORDER) begin
        order_entry_t entry = image[ORDER_ENTRY_BITS-1:0];
        st.order_stale.delete(slot);
        st.mark_uncertain.delete(slot);
        if (entry.valid) begin
          st.orders[slot] = entry;
          st.order_invalid.delete(slot);
        end else begin
          st.orders.delete(slot);
          st.order_invalid[slot] = image;
        end
        if (kill_set_anywhere()) rearm_by_write(slot);
      end else if (table_id == TABLE_POSITION) begin
        position_entry_t position = image[POSITION_ENTRY_BITS-1:0];
        st.position_stale.delete(slot);
        if (position.valid) begin
          st.positions[slot] = position;
          st.position_invalid.delete(slot);
        end else begin
          st.positions.delete(slot);
          st.position_invalid[slot] = image;
        end
      end else begin
        st.account_state[row] = image[ACCOUNT_STATE_BITS-1:0];
      end
      return 1'b1;
    endfunction

    protected function bit table_stage(int unsigned table_id, int unsigned row);
      bank_key_t key = key_of(table_id, row);
      if (!st.open_bank.exists(key) && st.open_bank.size() >= STAGING_ROWS) return 1'b0;
      st.open_bank[key] = table_data_image() & row_mask(row_bits(table_id));
      return 1'b1;
    endfunction

    // STATE TABLE ACCESS

    protected function void open_access(longint unsigned cycle, bit is_read, int unsigned table_id,
                                        int unsigned row, int unsigned way);
      // A replay of the command keeps the one already open and settles nothing twice.
      if (replaying && !(access_open && access_accepted == cycle)) return;

      // Place the last command's slot before its record is reused. Its windows ended before its
      // response, so the reports seen so far place it. A report may still come in a window that
      // began before the response, so the response is judged again once those windows have ended.
      if (!replaying && access_answered) begin
        access_answer_t answer = open_answer(1'b0);
        void'(judge_access(answer, cycle, 1'b1, answer.complaint));
        answers_held.push_back(answer);
        access_answered = 1'b0;
      end
      if (!replaying) last_write_settles = 1'b1;
      access_call = this_call();
      access_open = 1'b1;
      access_answered = 1'b0;
      access_is_read = is_read;
      access_accepted = cycle;
      access_table = table_id;
      access_row = row;
      access_way = way;
      access_before = st.clone();
      access_rearms = 1'b0;
      access_lap = 1'b0;
      access_marked = 1'b0;
      read_candidates.delete();
      read_candidate_care.delete();
      read_settled = 1'b0;
    endfunction

    protected function void hold_command(longint unsigned cycle, bit is_read, int unsigned table_id,
                                         int unsigned row, int unsigned way);
      st.command_waiting = 1'b1;
      st.command_is_read = is_read;
      st.command_table = table_id;
      st.command_row = row;
      st.command_way = way;
      st.command_next_window = config_cycle(cycle);
      st.command_end_window = st.command_next_window + WINDOW_CYCLES * ACCESS_WAIT_WINDOWS;
    endfunction

    protected function row_store_t take_row(erd_model_state state, int unsigned table_id,
                                            int unsigned row, int unsigned way);
      row_store_t stored = '{default: '0};
      int unsigned slot = row * WAYS + way;
      if (table_id == TABLE_OPEN_ORDER) begin
        stored.present = state.orders.exists(slot);
        if (stored.present) stored.order = state.orders[slot];
        stored.invalid_present = state.order_invalid.exists(slot);
        if (stored.invalid_present) stored.invalid = state.order_invalid[slot];
        stored.stale = state.order_stale.exists(slot);
        stored.uncertain_present = state.mark_uncertain.exists(slot);
        if (stored.uncertain_present) stored.uncertain = state.mark_uncertain[slot];
      end else if (table_id == TABLE_POSITION) begin
        stored.present = state.positions.exists(slot);
        if (stored.present) stored.position = state.positions[slot];
        stored.invalid_present = state.position_invalid.exists(slot);
        if (stored.invalid_present) stored.invalid = state.position_invalid[slot];
        stored.stale = state.position_stale.exists(slot);
      end else begin
        stored.present = state.account_state.exists(row);
        if (stored.present) stored.account = state.account_state[row];
      end
      return stored;
    endfunction

    protected function void put_row(erd_model_state state, int unsigned table_id, int unsigned row,
                                    int unsigned way, row_store_t stored);
      int unsigned slot = row * WAYS + way;
      if (table_id == TABLE_OPEN_ORDER) begin
        if (stored.present) state.orders[slot] = stored.order;
        else state.orders.delete(slot);
        if (stored.invalid_present) state.order_invalid[slot] = stored.invalid;
        else state.order_invalid.delete(slot);
        if (stored.stale) state.order_stale[slot] = 1'b1;
        else state.order_stale.delete(slot);
        if (stored.uncertain_present) state.mark_uncertain[slot] = stored.uncertain;
        else state.mark_uncertain.delete(slot);
      end else if (table_id == TABLE_POSITION) begin
        if (stored.present) state.positions[slot] = stored.position;
        else state.positions.delete(slot);
        if (stored.invalid_present) state.position_invalid[slot] = stored.invalid;
        else state.position_invalid.delete(slot);
        if (stored.stale) state.position_stale[slot] = 1'b1;
        else state.position_stale.delete(slot);
      end else if (stored.present) begin
        state.account_state[row] = stored.account;
      end else begin
        state.account_state.delete(row);
      end
    endfunction

    // Bits outside `care` are open: all but valid of a freed row.
    protected function row_image_t state_image(erd_model_state state, int unsigned table_id,
                                               int unsigned row, int unsigned way,
                                               output row_image_t care);
      row_image_t image = '0;
      int unsigned slot = row * WAYS + way;
      bit known = 1'b1;
      care = row_mask(row_bits(table_id));
      if (table_id == TABLE_OPEN_ORDER) begin
        if (state.orders.exists(slot)) image[ORDER_ENTRY_BITS-1:0] = state.orders[slot];
        else if (state.order_invalid.exists(slot)) image = state.order_invalid[slot];
        else if (state.order_stale.exists(slot)) known = 1'b0;
      end else if (table_id == TABLE_POSITION) begin
        if (state.positions.exists(slot)) image[POSITION_ENTRY_BITS-1:0] = state.positions[slot];
        else if (state.position_invalid.exists(slot)) image = state.position_invalid[slot];
        else if (state.position_stale.exists(slot)) known = 1'b0;
      end else if (state.account_state.exists(row)) begin
        image[ACCOUNT_STATE_BITS-1:0] = state.account_state[row];
      end
      if (!known) care = row_image_t'(1);
      // An entry whose walker mark is open may hold either value of its two cancel flags.
      if (table_id == TABLE_OPEN_ORDER && known && state.mark_uncertain.exists(slot)) begin
        care[ORDER_CANCEL_PENDING_BIT]   = 1'b0;
        care[ORDER_CANCEL_REQUESTED_BIT] = 1'b0;
      end
      return image & care;
    endfunction

    protected function bit report_between(longint unsigned first, longint unsigned last,
                                          longint unsigned limit);
      foreach (report_cycles[i]) begin
        if (report_cycles[i] >= first && report_cycles[i] <= last && report_cycles[i] < limit)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // The command is undone in the live state and in every kept state taken after it, and a
    // replay of it is refused again, so that no branch or checkpoint brings it back.
    protected function string refuse_access();
      string complaint = "";
      refused_calls[access_call] = 1'b1;
      for (int i = int'(write_doubts.size()) - 1; i >= 0; i--)
      if (write_doubts[i].number == access_call) write_doubts.delete(i);
      foreach (branch_log[i]) if (branch_log[i].number == access_call) branch_log[i].response = RESP_SLVERR;
      foreach (cp_log[i]) if (cp_log[i].number == access_call) cp_log[i].response = RESP_SLVERR;
      undo_access(st, 1'b1);
      foreach (branches[i]) if (branches[i].first_call > access_call) undo_access(branches[i].state, 1'b0);
      if (cp_valid && cp_first_call > access_call) undo_access(cp_state, 1'b0);

      // Cancel counts of the written entry
      if (access_marked) begin
        unmark_refused(cancel_set);
        foreach (branches[i])
        if (branches[i].first_call > access_call) unmark_refused(branches[i].cancel_set);
        if (cp_valid && cp_first_call > access_call) unmark_refused(cp_cancel_set);
        access_marked = 1'b0;
      end

      // Lap of the WRITE
      if (access_lap) begin
        int unsigned laps = st.walk_laps;
        for (int i = int'(lap_grants.size()) - 1; i >= 0; i--)
        if (lap_grants[i].write && lap_grants[i].number == access_call) lap_grants.delete(i);
        undo_lap(st);
        foreach (branches[i]) if (branches[i].first_call > access_call) undo_lap(branches[i].state);
        if (cp_valid && cp_first_call > access_call) undo_lap(cp_state);
        if (relap_cycle == access_relap) begin
          relap_known = access_relap_known_before;
          relap_cycle = access_relap_before;
        end
        if (order_generation == access_lap_generation && st.walk_generation == access_lap_generation
            && order_wraps > st.walk_laps && order_wraps <= laps)
          complaint = $sformatf(
              "a gate cancel went back through set 0 on the lap of the WRITE accepted at %0d, which was refused",
              access_accepted
          );
        access_lap = 1'b0;
      end
      if (access_table == TABLE_OPEN_ORDER && kill_set_anywhere() && !st.scan_due) walker_scan();
      return complaint;
    endfunction

    // Takes back the lap a refused WRITE granted, which started the walk when no later kill or
    // cancel reject added one.
    protected function void undo_lap(erd_model_state state);
      if (state.walk_generation != access_lap_generation) return;
      if (state.walk_laps > 0) state.walk_laps--;
      else state.walk_running = 1'b0;
      if (state.last_walk_start == access_lap_walk_start)
        state.last_walk_start = access_lap_walk_start_before;
    endfunction

    protected function void unmark_refused(ref cancel_table_t cancels);
      if (!access_mark_existed) cancels.delete(access_mark_key);
      else cancels[access_mark_key] = access_mark_before;
    endfunction

    // A refused READ leaves TABLE_DATA as it was, and a refused WRITE leaves its row.
    protected function void undo_access(erd_model_state state, bit check);
      row_image_t care;
      bit saved = state.write_saved && state.write_saved_call == access_call;
      state.table_error = 1'b1;
      state.table_error_exact = 1'b1;
      state.command_waiting = 1'b0;
      if (access_is_read) begin
        state.table_data = access_before.table_data;
        state.table_data_exact = access_before.table_data_exact;
        return;
      end
      if (check && state_image(state, access_table, access_row, access_way, care) != access_written)
      begin
        count_error($sformatf(
                    "an event changed table %0d row %0d way %0d under a refused WRITE",
                    access_table,
                    access_row,
                    access_way
                    ));
      end

      // Every report of the 16 windows was placed ahead of the refused WRITE and is kept.
      state.ledger_suspended = access_before.ledger_suspended;
      put_row(state, access_table, access_row, access_way,
              saved ? state.write_before : take_row(access_before, access_table, access_row,
                                                    access_way));
      state.write_saved = 1'b0;
    endfunction

    // The access is ordered after every event that arrived before `from` and before every event
    // that arrived at or after `limit`.
    protected function void collect_candidates(longint unsigned from, longint unsigned limit);
      int base = -1;
      read_candidates.delete();
      read_candidate_care.delete();
      read_settled = 1'b1;
      read_history_complete = keep_history;
      if (!read_history_complete) return;
      foreach (history_arrival[i]) if (history_arrival[i] < from) base = i;
      if (base < 0) begin
        read_history_complete = 1'b0;
        return;
      end
      for (int i = base; i < history_arrival.size(); i++) begin
        row_image_t care;
        if (i > base && history_arrival[i] >= limit) continue;
        read_candidates.push_back(state_image(
                                  history_state[i], access_table, access_row, access_way, care));
        read_candidate_care.push_back(care);
      end
    endfunction

    protected function void note_event(longint unsigned arrival);
      longint unsigned horizon;
      bit judging;
      longint unsigned judged_from;
      if (replaying) return;
      horizon = call_cycle > HISTORY_CYCLES ? call_cycle - HISTORY_CYCLES : 0;
      if (access_open || access_answered) begin
        if (access_accepted < horizon + 2 * WINDOW_CYCLES)
          horizon = access_accepted > 2 * WINDOW_CYCLES ? access_accepted - 2 * WINDOW_CYCLES : 0;
      end

      // Reports of the windows of every command still to be judged
      judging = access_open || access_answered || answers_held.size() != 0;
      judged_from = answers_held.size() != 0 ? answers_held[0].accepted : access_accepted;
      while (report_cycles.size() > 0 && report_cycles[0] + HISTORY_CYCLES < call_cycle &&
             !(judging && report_cycles[0] >= judged_from))
      void'(report_cycles.pop_front());
      if (!keep_history) return;
      history_arrival.push_back(arrival);
      history_state.push_back(st.clone());
      while (history_arrival.size() > 1 && history_arrival[1] < horizon) begin
        void'(history_arrival.pop_front());
        void'(history_state.pop_front());
        history_dropped++;
      end
    endfunction

    // REGISTER READS

    protected function bit traffic_near(longint unsigned cycle);
      if (cp_valid) return 1'b1;
      if (st.any_order && cycle < st.last_order + COUNTER_SETTLE) return 1'b1;
      if (st.any_report && cycle < st.last_report + COUNTER_SETTLE) return 1'b1;
      return 1'b0;
    endfunction

    // The kill pin is first seen some cycles before the bit it sets.
    protected function bit pin_settled(longint unsigned cycle);
      return !(st.pin_rise_seen && cycle <= st.pin_rise + KILL_PIN_DELAY + 1);
    endfunction

    // Kill bits in force in `cycle`, with the changes not yet applied.
    protected function void kills_at(longint unsigned cycle, int unsigned account,
                                     output bit global_killed, output bit [SESSIONS-1:0] sessions,
                                     output bit account_killed);
      global_killed = st.kill_global;
      sessions = st.kill_session;
      account_killed = st.kill_account.exists(account);
      foreach (st.changes[i]) begin
        if (st.changes[i].effective > cycle) continue;
        case (st.changes[i].kind)
          CHANGE_GLOBAL: global_killed = st.changes[i].value[0];
          CHANGE_SESSION: sessions = st.changes[i].value[SESSIONS-1:0];
          CHANGE_ACCOUNT: begin
            if (st.changes[i].index == account) account_killed = st.changes[i].value[0];
          end
          default: ;
        endcase
      end
    endfunction

    protected function int unsigned commits_by(longint unsigned cycle);
      int unsigned count = 0;
      foreach (st.pending[i]) if (st.pending[i].boundary <= cycle) count++;
      return count;
    endfunction

    // The drain as STATUS shows it in `cycle`, with the commits whose boundary has passed by then.
    protected function drain_e drain_read(longint unsigned cycle);
      bit known = st.drain_known;
      longint unsigned boundary = st.drain_boundary;
      int unsigned rows = st.drain_rows;
      int unsigned commits = 0;
      foreach (st.pending[i]) begin
        if (st.pending[i].boundary > cycle) continue;
        known = 1'b1;
        boundary = st.pending[i].boundary;
        rows = st.pending[i].bank.size();
        commits++;
      end
      if (commits > 1) return DRAIN_UNKNOWN;
      return drain_after(known, boundary, rows, cycle);
    endfunction

    // A read returns the register as it stands in the cycle after its acceptance.
    protected function void read_register(longint unsigned cycle, bit [11:0] address,
                                          output read_expect_t expected);
      bit [11:0] word = {address[11:2], 2'b00};
      bit [31:0] data = '0;
      bit [31:0] care = '1;
      longint unsigned next = cycle + 1;
      bit global_killed;
      bit [SESSIONS-1:0] sessions;
      bit account_killed;
      expected = '{default: '0};

      if (word == REG_ID) begin
        data = GATE_ID;
      end else if (word == REG_CONTROL) begin
        data[CONTROL_ENABLE] = st.control_enable;
      end else if (word == REG_STATUS) begin
        drain_e drain = drain_read(next);
        data[STATUS_INIT_DONE] = st.init_done;
        data[STATUS_DRAINING]  = drain == DRAIN_BUSY;
        // Bit 3 is the index of the open bank, which swaps at every commit boundary.
        data[STATUS_OPEN_BANK] = st.open_bank_index ^ commits_by(next) [0];
        // STATUS.walking is judged by the scoreboard once any kill has been set. The end of init
        // is seen only when the streams open, so STATUS is left open until then.
        care[STATUS_DRAINING]  = drain != DRAIN_UNKNOWN;
        care[STATUS_WALKING]   = !st.any_kill;
        if (!st.init_done) care = '0;
      end else if (word == REG_EPOCH) begin
        data = st.epoch + commits_by(next);
      end else if (word == REG_KILL_GLOBAL) begin
        kills_at(next, 0, global_killed, sessions, account_killed);
        data[0] = global_killed;
        care[0] = pin_settled(cycle);
      end else if (word == REG_KILL_SESSION) begin
        kills_at(next, 0, global_killed, sessions, account_killed);
        data = sessions;
      end else if (word == REG_KILL_ACCOUNT_INDEX) begin
        data = st.kill_account_index;
      end else if (word == REG_KILL_ACCOUNT) begin
        bit [31:0] index = written_now(REG_KILL_ACCOUNT_INDEX, cycle) ?
            st.register_before[REG_KILL_ACCOUNT_INDEX] : st.kill_account_index;
        kills_at(next, index, global_killed, sessions, account_killed);
        data[0] = index < ACCOUNTS && account_killed;
      end else if (word == REG_REF_MAX_AGE_LO) begin
        data = st.shadow_max_age[31:0];
      end else if (word == REG_REF_MAX_AGE_HI) begin
        data = st.shadow_max_age[63:32];
      end else if (word == REG_TABLE_SELECT) begin
        data = st.table_select;
      end else if (word == REG_TABLE_ROW) begin
        data = st.table_row;
      end else if (word == REG_TABLE_STATUS) begin
        data[TABLE_STATUS_ERROR] = st.table_error;
        care[TABLE_STATUS_ERROR] = st.table_error_exact;
        // A refused COMMIT may set the error bit too.
        if (st.any_table_command && !st.commit_refused_since_command) begin
          expected.after_command = 1'b1;
          expected.status = 1'b1;
          expected.command_accepted = st.last_table_command;
          if (cycle == st.last_table_command) begin
            data[TABLE_STATUS_ERROR] = st.error_before_command;
            care[TABLE_STATUS_ERROR] = st.error_before_exact;
          end
        end
      end else if (word >= REG_TABLE_DATA && word < REG_TABLE_DATA + 4 * TABLE_DATA_WORDS) begin
        int unsigned index = (word - REG_TABLE_DATA) / 4;
        data = st.table_data[index];
        care = st.table_data_exact[index] ? '1 : '0;
        if (st.any_table_command) begin
          expected.after_command = 1'b1;
          expected.command_accepted = st.last_table_command;
          expected.answered_data = data;
          expected.answered_care = care;
          data = st.data_before_command[index];
          care = st.data_before_exact[index] ? '1 : '0;
        end
      end else if (word >= REG_SESSION_CONFIG && word < REG_SESSION_CONFIG + SESSIONS *
                   SESSION_CONFIG_STRIDE) begin
        int unsigned session = (word - REG_SESSION_CONFIG) / SESSION_CONFIG_STRIDE;
        int unsigned offset = (word - REG_SESSION_CONFIG) % SESSION_CONFIG_STRIDE;
        if (offset == SESSION_CONFIG_ENABLE) data[0] = st.shadow_session[session].enabled;
        else if (offset == SESSION_CONFIG_RATE) data = st.shadow_session[session].rate;
        else if (offset == SESSION_CONFIG_BURST) data[15:0] = st.shadow_session[session].burst;
      end else if (word >= REG_REASON_COUNT && word < REG_REASON_COUNT + 4 * REASON_COUNTERS) begin
        data = st.reason_counter[(word-REG_REASON_COUNT)/4];
        care = traffic_near(cycle) ? '0 : '1;
      end else if (word >= REG_REPORT_COUNT && word < REG_UNKNOWN_REPORTS) begin
        data = st.report_counter[(word-REG_REPORT_COUNT)/4];
        care = traffic_near(cycle) ? '0 : '1;
      end else if (word == REG_UNKNOWN_REPORTS) begin
        data = st.unknown_counter;
        care = traffic_near(cycle) ? '0 : '1;
      end else if (word == REG_OVERFILLS) begin
        data = st.overfill_counter;
        care = traffic_near(cycle) ? '0 : '1;
      end else if (word == REG_AUDIT_DROPS) begin
        // Drops depend on the audit sink, which the model does not see.
        care = '0;
      end else if (word == REG_WALKER_CANCELS) begin
        data = st.walker_counter;
        care = st.any_kill ? '0 : '1;
      end else if (word == REG_MALFORMED_REPORTS) begin
        data = st.malformed_counter;
        care = traffic_near(cycle) ? '0 : '1;
      end

      // A read taken in the cycle of a write of the same register returns the value before it.
      if (holds_write(word) && written_now(word, cycle)) begin
        data = st.register_before[word];
        care = st.register_before_care[word];
        expected.after_command = 1'b0;
      end
      expected.data = data;
      expected.care = care;
    endfunction

    // The value a write finds, for a read in its own cycle. The table command before it has been
    // answered, so TABLE_DATA holds its result.
    protected function void do_read(longint unsigned cycle, bit [11:0] address,
                                    output bit [31:0] data, output bit [31:0] care);
      read_expect_t expected;
      read_register(cycle, address, expected);
      data = expected.data;
      care = expected.care;
      if (expected.after_command && !expected.status) begin
        data = expected.answered_data;
        care = expected.answered_care;
      end
    endfunction

    protected function bit written_now(bit [11:0] word, longint unsigned cycle);
      return st.register_write.exists(word) && st.register_write[word] == cycle;
    endfunction

    protected function bit holds_write(bit [11:0] word);
      if (word inside {REG_CONTROL, REG_KILL_GLOBAL, REG_KILL_SESSION, REG_KILL_ACCOUNT_INDEX,
                       REG_KILL_ACCOUNT, REG_REF_MAX_AGE_LO, REG_REF_MAX_AGE_HI, REG_TABLE_SELECT,
                       REG_TABLE_ROW})
        return 1'b1;
      if (word >= REG_TABLE_DATA && word < REG_TABLE_DATA + 4 * TABLE_DATA_WORDS) return 1'b1;
      return word >= REG_SESSION_CONFIG &&
          word < REG_SESSION_CONFIG + SESSIONS * SESSION_CONFIG_STRIDE;
    endfunction

    // INVARIANTS

    // Recomputes one position and one account from the open entries and the fill ledger.
    protected function void check_position_ledger(bit [15:0] account, bit [15:0] instrument);
      longint unsigned open_buy = 0;
      longint unsigned open_sell = 0;
      bit [127:0] open_notional = '0;
      longint net_expected;
      longint net;
      longint unsigned table_buy, table_sell;
      bit [95:0] table_open, table_executed;
      bit [31:0] position_key = {account, instrument};

      if (st.ledger_suspended || account >= ACCOUNTS) return;
      foreach (st.orders[index]) begin
        order_entry_t entry = st.orders[index];
        if (entry.account != account) continue;
        open_notional += reserve_notional(entry);
        if (entry.instrument != instrument) continue;
        if (entry.side) open_sell += longint'(reserve_quantity(entry));
        else open_buy += longint'(reserve_quantity(entry));
      end
      net_expected = st.fill_net.exists(position_key) ? st.fill_net[position_key] : 0;
      if (!get_position(account, instrument, net, table_buy, table_sell)) begin
        net = 0;
        table_buy = 0;
        table_sell = 0;
        if (net_expected != 0 || open_buy != 0 || open_sell != 0) begin
          count_error($sformatf(
                      "position %0d/%0d missing, expected net %0d buy %0d sell %0d",
                      account,
                      instrument,
                      net_expected,
                      open_buy,
                      open_sell
                      ));
        end
      end else if (net != net_expected || table_buy != open_buy || table_sell != open_sell) begin
        count_error($sformatf(
                    "position %0d/%0d is net %0d buy %0d sell %0d, entries give %0d %0d %0d",
                    account,
                    instrument,
                    net,
                    table_buy,
                    table_sell,
                    net_expected,
                    open_buy,
                    open_sell
                    ));
      end
      get_account(account, table_open, table_executed);
      if ({32'b0, table_open} != open_notional) begin
        count_error(
            $sformatf(
            "account %0d open notional %0d, entries give %0d", account, table_open, open_notional));
      end
    endfunction

    // Re-checks an accepted new order or replace against the limits, on the state after it.
    protected function void check_accepted_limits(
        order_beat0_t head, order_beat1_t tail, bit [127:0] notional, bit sell, bit is_new,
        bit [127:0] delta_quantity, bit [127:0] delta_notional, account_row_t account_row,
        instrument_row_t instrument_row);
      longint net;
      longint unsigned open_buy, open_sell;
      int unsigned index;
      bit exposure_sell = sell;
      bit [127:0] credit = credit_used(head.account);
      account_state_t state = account_state_of(head.account);
      bit [127:0] credit_sum = {32'b0, state.open_notional} + {32'b0, state.executed_notional};

      if (!is_new && find_order(head.session[4:0], head.client_order_id, index)) begin
        exposure_sell = st.orders[index].side;
      end
      position_values(head.account, head.instrument, net, open_buy, open_sell);
      if (!st.enable_in_force || st.kill_global || st.kill_session[head.session[4:0]] ||
          st.kill_account.exists(
              head.account
          )) begin
        count_error("accepted an order while disabled or killed");
      end
      if (tail.quantity == '0 || tail.quantity > account_row.max_quantity ||
          notional > {64'b0, account_row.max_notional}) begin
        count_error("accepted an order above its quantity or notional limit");
      end
      if (is_new || delta_quantity != '0) begin
        if (!exposure_sell && net + longint'(open_buy) > long_limit_of(account_row)) begin
          count_error("accepted an order past the long limit");
        end
        if (exposure_sell && longint'(open_sell) - net > short_limit_of(account_row)) begin
          count_error("accepted an order past the short limit");
        end
        if (exposure_sell && instrument_row.short_sell_restricted[account_row.account_class] &&
            longint'(open_sell) - net > 0) begin
          count_error("accepted a restricted short sale");
        end
      end
      if ((is_new || delta_notional != '0) &&
          (credit_sum >= NOTIONAL_RANGE || credit > {32'b0, account_row.credit_limit})) begin
        count_error("accepted an order past the credit limit");
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endpackage
