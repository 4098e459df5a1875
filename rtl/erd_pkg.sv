// Shared types, record formats, reason codes and sizes of the Erdre-PTR gate.
package erd_pkg;

  // Every build uses a different subset of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // BUILD SIZES
  // One of ERD_SIZE_SMALL (tests), ERD_SIZE_PNR (layout), ERD_SIZE_FORMAL (unit proofs) or none
  // (full size) is defined per build.
`ifdef ERD_SIZE_SMALL
  localparam int unsigned INSTRUMENTS = 256;
  localparam int unsigned ACCOUNTS = 64;
  localparam int unsigned OPEN_SETS = 16;
  localparam int unsigned POSITION_SETS = 16;
`elsif ERD_SIZE_PNR
  localparam int unsigned INSTRUMENTS = 4096;
  localparam int unsigned ACCOUNTS = 1024;
  localparam int unsigned OPEN_SETS = 1024;
  localparam int unsigned POSITION_SETS = 1024;
`elsif ERD_SIZE_FORMAL
  localparam int unsigned INSTRUMENTS = 2;
  localparam int unsigned ACCOUNTS = 2;
  localparam int unsigned OPEN_SETS = 2;
  localparam int unsigned POSITION_SETS = 2;
`else
  localparam int unsigned INSTRUMENTS = 32768;
  localparam int unsigned ACCOUNTS = 1024;
  localparam int unsigned OPEN_SETS = 16384;
  localparam int unsigned POSITION_SETS = 16384;
`endif

  localparam int unsigned SESSIONS = 32;
  localparam int unsigned WAYS = 4;
  localparam int unsigned INSTRUMENT_INDEX_WIDTH = $clog2(INSTRUMENTS);
  localparam int unsigned ACCOUNT_INDEX_WIDTH = $clog2(ACCOUNTS);
  localparam int unsigned SESSION_INDEX_WIDTH = $clog2(SESSIONS);
  localparam int unsigned OPEN_SET_WIDTH = $clog2(OPEN_SETS);
  localparam int unsigned POSITION_SET_WIDTH = $clog2(POSITION_SETS);
  localparam int unsigned WAY_WIDTH = $clog2(WAYS);

  // Init walks every row of the deepest table once.
  localparam int unsigned INIT_ROWS = INSTRUMENTS;
  localparam int unsigned INIT_ROW_WIDTH = $clog2(INIT_ROWS);

  // SCHEDULE
  localparam int unsigned PHASES = 4;
  localparam int unsigned PHASE_WIDTH = 2;
  localparam logic [PHASE_WIDTH-1:0] PHASE_ORDER_READ = 2'd0;
  localparam logic [PHASE_WIDTH-1:0] PHASE_REPORT_READ = 2'd1;
  localparam logic [PHASE_WIDTH-1:0] PHASE_ORDER_WRITE = 2'd2;
  localparam logic [PHASE_WIDTH-1:0] PHASE_REPORT_WRITE = 2'd3;

  localparam int unsigned VERDICT_LATENCY = 32;  // first beat to verdict, in cycles
  localparam int unsigned CYCLE_STAMP_WIDTH = 6;  // arrival cycle modulo 64
  localparam int unsigned HISTORY_DEPTH = 4;  // rounds W+1 and W+2, two lanes each
  localparam int unsigned SKID_DEPTH = 16;
  localparam int unsigned AUDIT_FIFO_DEPTH = 16;  // in 256-bit beats
  localparam int unsigned CANCEL_QUEUE_DEPTH = 8;  // gate cancel records, one credit each
  localparam int unsigned STAGING_ROWS = 64;  // per bank
  localparam int unsigned ACCESS_WAIT_WINDOWS = 16;  // state-table access, idle report slot search

  // FIELD WIDTHS
  localparam int unsigned BEAT_WIDTH = 256;
  localparam int unsigned REF_BEAT_WIDTH = 128;
  localparam int unsigned PRICE_WIDTH = 40;
  localparam int unsigned QUANTITY_WIDTH = 32;
  localparam int unsigned MULTIPLIER_WIDTH = 24;
  localparam int unsigned UNIT_NOTIONAL_WIDTH = 64;  // |price| x multiplier
  localparam int unsigned NOTIONAL_WIDTH = 96;
  localparam int unsigned POSITION_WIDTH = 48;
  localparam logic [POSITION_WIDTH-1:0] POSITION_MAX = {1'b0, {(POSITION_WIDTH - 1) {1'b1}}};
  localparam logic [POSITION_WIDTH-1:0] POSITION_MIN = {1'b1, {(POSITION_WIDTH - 1) {1'b0}}};
  localparam int unsigned TOD_WIDTH = 64;
  localparam int unsigned SEQUENCE_WIDTH = 32;
  localparam int unsigned EPOCH_WIDTH = 32;
  localparam int unsigned REASON_WIDTH = 8;
  localparam int unsigned COID_WIDTH = 64;
  localparam int unsigned SESSION_FIELD_WIDTH = 8;
  localparam int unsigned ACCOUNT_FIELD_WIDTH = 16;
  localparam int unsigned INSTRUMENT_FIELD_WIDTH = 16;
  localparam int unsigned TICK_RECIP_WIDTH = 41;
  localparam int unsigned TICK_RECIP_SHIFT = 40;
  localparam int unsigned LOT_RECIP_WIDTH = 33;
  localparam int unsigned LOT_RECIP_SHIFT = 32;
  localparam int unsigned RATE_WIDTH = 32;  // tokens per ns, 32 fraction bits
  localparam int unsigned BURST_WIDTH = 16;  // whole tokens
  localparam int unsigned TOKEN_FRACTION_WIDTH = 32;
  localparam int unsigned TOKEN_WIDTH = BURST_WIDTH + TOKEN_FRACTION_WIDTH;
  localparam int unsigned ACCOUNT_CLASS_WIDTH = 3;
  localparam int unsigned ACCOUNT_CLASSES = 8;
  localparam int unsigned BPS_WIDTH = 16;
  // Basis-point collar bound is floor(|ref| x bps x BPS_SCALE / 2^BPS_SHIFT).
  localparam int unsigned BPS_SHIFT = 36;
  localparam logic [22:0] BPS_SCALE = 23'd6871948;

  // RECORD KINDS
  localparam logic [7:0] KIND_ORDER = 8'h4F;
  localparam logic [7:0] KIND_REPORT = 8'h52;
  localparam logic [7:0] KIND_REF_PRICE = 8'h50;

  typedef enum logic [7:0] {
    ORDER_NEW     = 8'd0,
    ORDER_CANCEL  = 8'd1,
    ORDER_REPLACE = 8'd2
  } order_type_e;

  typedef enum logic [7:0] {
    SIDE_BUY  = 8'd0,
    SIDE_SELL = 8'd1
  } side_e;

  typedef enum logic [7:0] {
    REPORT_ACK          = 8'd0,
    REPORT_PARTIAL_FILL = 8'd1,
    REPORT_FULL_FILL    = 8'd2,
    REPORT_CANCEL_ACK   = 8'd3,
    REPORT_REJECT       = 8'd4,
    REPORT_UNSOLICITED  = 8'd5
  } report_type_e;
  localparam int unsigned REPORT_TYPES = 6;

  // ORDER RECORD, two beats, keys in beat 0
  typedef struct packed {
    logic [127:0] client_data;  // opaque, forwarded only
    logic [COID_WIDTH-1:0] client_order_id;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [SESSION_FIELD_WIDTH-1:0] session;
    logic [7:0] side;
    logic [7:0] order_type;
    logic [7:0] kind;
  } order_beat0_t;

  typedef struct packed {
    logic [159:0] client_data;
    logic [QUANTITY_WIDTH-1:0] quantity;
    logic [23:0] reserved;
    logic signed [PRICE_WIDTH-1:0] price;
  } order_beat1_t;

  // REPORT RECORD, one beat
  typedef struct packed {
    logic [47:0] exchange_data;  // opaque
    logic [QUANTITY_WIDTH-1:0] quantity;  // fill quantity, or live open quantity
    logic [7:0] reserved;
    logic signed [PRICE_WIDTH-1:0] price;  // fill price, or live price
    logic [COID_WIDTH-1:0] client_order_id;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [SESSION_FIELD_WIDTH-1:0] session;
    logic [7:0] request;  // order_type_e of the request answered
    logic [7:0] report_type;
    logic [7:0] kind;
  } report_beat_t;

  // REFERENCE PRICE BEAT
  typedef struct packed {
    logic [55:0] reserved;
    logic signed [PRICE_WIDTH-1:0] price;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [7:0] flags;  // bit 0 clears the reference
    logic [7:0] kind;
  } ref_beat_t;

  localparam int unsigned REF_FLAG_CLEAR = 0;

  // EGRESS SIDEBAND
  typedef struct packed {
    logic [SEQUENCE_WIDTH-1:0] sequence_number;
    logic gate_originated;
  } egress_user_t;
  localparam int unsigned EGRESS_USER_WIDTH = $bits(egress_user_t);

  // VERDICT
  typedef struct packed {
    logic [SEQUENCE_WIDTH-1:0] sequence_number;
    logic [COID_WIDTH-1:0] client_order_id;
    logic [SESSION_FIELD_WIDTH-1:0] session;
    logic [REASON_WIDTH-1:0] reason;
    logic accept;
  } verdict_t;

  // REJECT REASONS
  // A lower code has priority. Static reasons come before loop reasons.
  typedef enum logic [REASON_WIDTH-1:0] {
    REASON_NONE                  = 8'h00,
    REASON_FRAMING               = 8'h01,
    REASON_BAD_FIELD             = 8'h02,
    REASON_GATE_DISABLED         = 8'h03,
    REASON_UNKNOWN_SESSION       = 8'h04,
    REASON_UNKNOWN_ACCOUNT       = 8'h05,
    REASON_UNKNOWN_INSTRUMENT    = 8'h06,
    REASON_KILL_GLOBAL           = 8'h07,
    REASON_KILL_SESSION          = 8'h08,
    REASON_KILL_ACCOUNT          = 8'h09,
    REASON_BAD_QUANTITY          = 8'h0A,
    REASON_MAX_QUANTITY          = 8'h0B,
    REASON_MAX_NOTIONAL          = 8'h0C,
    REASON_TICK                  = 8'h0D,
    REASON_LOT                   = 8'h0E,
    REASON_RESTRICTED            = 8'h0F,
    REASON_REF_MISSING           = 8'h10,
    REASON_REF_STALE             = 8'h11,
    REASON_COLLAR                = 8'h12,
    REASON_DUPLICATE             = 8'h20,
    REASON_UNKNOWN_ORDER         = 8'h21,
    REASON_CANCEL_PENDING        = 8'h22,
    REASON_REPLACE_PENDING       = 8'h23,
    REASON_ORDER_SET_FULL        = 8'h24,
    REASON_POSITION_SET_FULL     = 8'h25,
    REASON_SHORT_SELL_RESTRICTED = 8'h26,
    REASON_LONG_LIMIT            = 8'h27,
    REASON_SHORT_LIMIT           = 8'h28,
    REASON_CREDIT_OVERFLOW       = 8'h29,
    REASON_CREDIT_LIMIT          = 8'h2A,
    REASON_SESSION_RATE          = 8'h2B,
    REASON_ACCOUNT_RATE          = 8'h2C
  } reason_e;
  localparam int unsigned REASON_COUNTERS = 64;  // codes 0x00 to 0x3F are counted

  // AUDIT RECORD, two beats, beat 0 = bits 255:0
  typedef enum logic [1:0] {
    AUDIT_VERDICT = 2'd0,
    AUDIT_REPORT  = 2'd1,
    AUDIT_CANCEL  = 2'd2,
    AUDIT_ACCESS  = 2'd3
  } audit_kind_e;

  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] credit_after;
    logic [NOTIONAL_WIDTH-1:0] credit_before;
    logic signed [POSITION_WIDTH-1:0] position_after;
    logic signed [POSITION_WIDTH-1:0] position_before;
    logic [TOD_WIDTH-1:0] timestamp;
    logic [7:0] epoch;  // low bits of the epoch number
    logic [SEQUENCE_WIDTH-1:0] sequence_number;
    logic [COID_WIDTH-1:0] client_order_id;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [SESSION_INDEX_WIDTH-1:0] session;
    logic [3:0] request;
    logic [3:0] event_type;
    logic [REASON_WIDTH-1:0] reason;
    logic gap;
    audit_kind_e kind;
  } audit_record_t;

  // CONFIGURATION ROWS
  typedef struct packed {
    logic signed [31:0] collar_sell;  // increments or basis points below the reference
    logic signed [31:0] collar_buy;  // increments or basis points above the reference
    logic collar_bps;
    logic [ACCOUNT_CLASSES-1:0] short_sell_restricted;
    logic [ACCOUNT_CLASSES-1:0] restricted;
    logic [LOT_RECIP_WIDTH-1:0] lot_recip;
    logic [QUANTITY_WIDTH-1:0] lot_size;
    logic [TICK_RECIP_WIDTH-1:0] tick_recip;
    logic [31:0] tick_size;
    logic [MULTIPLIER_WIDTH-1:0] multiplier;
    logic valid;
  } instrument_row_t;

  typedef struct packed {
    logic [BURST_WIDTH-1:0] burst;
    logic [RATE_WIDTH-1:0] rate;
    logic [POSITION_WIDTH-1:0] short_limit;
    logic [POSITION_WIDTH-1:0] long_limit;
    logic [NOTIONAL_WIDTH-1:0] credit_limit;
    logic [63:0] max_notional;
    logic [QUANTITY_WIDTH-1:0] max_quantity;
    logic [ACCOUNT_CLASS_WIDTH-1:0] account_class;
    logic valid;
  } account_row_t;

  typedef struct packed {
    logic [TOD_WIDTH-1:0] stamp;  // time of day at arrival
    logic signed [PRICE_WIDTH-1:0] price;
    logic valid;
  } ref_row_t;

  typedef struct packed {
    logic [BURST_WIDTH-1:0] burst;
    logic [RATE_WIDTH-1:0] rate;
    logic enabled;
  } session_config_t;

  typedef struct packed {
    logic [63:0] ref_max_age;  // ns
  } global_config_t;

  // STATE ROWS
  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] open_notional;
    logic [QUANTITY_WIDTH-1:0] leaves;
  } requested_terms_t;

  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] open_notional;
    logic [UNIT_NOTIONAL_WIDTH-1:0] unit_notional;
    logic [QUANTITY_WIDTH-1:0] leaves;
    logic signed [PRICE_WIDTH-1:0] price;
  } live_terms_t;

  typedef struct packed {
    requested_terms_t requested;
    live_terms_t live;
    logic cancel_requested;
    logic cancel_pending;
    logic replace_pending;
    logic acknowledged;
    logic side;  // 1 = sell
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [COID_WIDTH-1:0] client_order_id;
    logic [SESSION_INDEX_WIDTH-1:0] session;
    logic valid;
  } order_entry_t;

  typedef struct packed {
    logic [POSITION_WIDTH-1:0] open_sell;
    logic [POSITION_WIDTH-1:0] open_buy;
    logic signed [POSITION_WIDTH-1:0] net;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic valid;
  } position_entry_t;

  typedef struct packed {
    logic [TOD_WIDTH-1:0] bucket_time;
    logic [TOKEN_WIDTH-1:0] bucket_level;
    logic [NOTIONAL_WIDTH-1:0] executed_notional;
    logic [NOTIONAL_WIDTH-1:0] open_notional;
  } account_state_t;

  typedef struct packed {
    logic [TOD_WIDTH-1:0]   bucket_time;
    logic [TOKEN_WIDTH-1:0] bucket_level;
  } bucket_t;

  localparam int unsigned INSTRUMENT_ROW_WIDTH = $bits(instrument_row_t);
  localparam int unsigned ACCOUNT_ROW_WIDTH = $bits(account_row_t);
  localparam int unsigned REF_ROW_WIDTH = $bits(ref_row_t);
  localparam int unsigned CONFIG_ROW_WIDTH =
      INSTRUMENT_ROW_WIDTH > ACCOUNT_ROW_WIDTH ? INSTRUMENT_ROW_WIDTH : ACCOUNT_ROW_WIDTH;
  localparam int unsigned ORDER_ENTRY_WIDTH = $bits(order_entry_t);
  localparam int unsigned POSITION_ENTRY_WIDTH = $bits(position_entry_t);
  localparam int unsigned ACCOUNT_STATE_WIDTH = $bits(account_state_t);

  // LANE RECORD
  // One per event and round. The order lane carries orders, the report lane carries reports, walker
  // visits and register accesses to state tables.
  typedef enum logic [2:0] {
    EVENT_NONE   = 3'd0,
    EVENT_ORDER  = 3'd1,
    EVENT_REPORT = 3'd2,
    EVENT_VISIT  = 3'd3,
    EVENT_ACCESS = 3'd4
  } event_kind_e;

  typedef enum logic [2:0] {
    TABLE_INSTRUMENT    = 3'd0,
    TABLE_ACCOUNT       = 3'd1,
    TABLE_REF_PRICE     = 3'd2,
    TABLE_OPEN_ORDER    = 3'd3,
    TABLE_POSITION      = 3'd4,
    TABLE_ACCOUNT_STATE = 3'd5
  } table_e;

  typedef struct packed {
    logic write;
    table_e table_id;
    logic [WAY_WIDTH-1:0] way;
    logic [23:0] row;  // set or direct row
  } access_t;

  typedef enum logic [1:0] {
    KILL_NONE    = 2'd0,
    KILL_GLOBAL  = 2'd1,
    KILL_SESSION = 2'd2,
    KILL_ACCOUNT = 2'd3
  } kill_e;

  typedef struct packed {
    logic [SEQUENCE_WIDTH-1:0] sequence_number;
    logic [TOD_WIDTH-1:0] tod;
    logic [CYCLE_STAMP_WIDTH-1:0] arrival_cycle;
    logic [PHASE_WIDTH-1:0] arrival_phase;
    kill_e killed;  // kill bits sampled in the cycle after the first beat
    logic disabled;  // gate enable sampled with the kill bits
    logic framing_error;  // truncated, wrong kind or wrong tlast
    logic bad_field;  // type, side or report type out of range
    logic [QUANTITY_WIDTH-1:0] quantity;
    logic signed [PRICE_WIDTH-1:0] price;
    logic [COID_WIDTH-1:0] client_order_id;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [SESSION_FIELD_WIDTH-1:0] session;
    logic [7:0] side;  // orders only
    logic [7:0] request;  // reports only
    logic [7:0] event_type;  // order_type_e or report_type_e
    access_t access;  // EVENT_ACCESS and EVENT_VISIT (row = set)
    logic visit_generation;  // walker generation at the launch of a visit
    event_kind_e kind;
  } lane_t;

  localparam lane_t LANE_IDLE = '0;

  // WALKER VISITS
  localparam int unsigned VISIT_LEFT_WIDTH = $clog2(WAYS + 1);  // markable ways left in a set

  typedef struct packed {
    logic generation;
    logic [OPEN_SET_WIDTH-1:0] set;
  } visit_t;

  // LOOP FLAGS into the decide cycle
  typedef struct packed {
    logic set_full;
    logic replace_pending;
    logic cancel_pending;
    logic unknown_order;
    logic duplicate;
  } order_flags_t;

  typedef struct packed {
    logic account_rate;
    logic credit_limit;
    logic credit_overflow;
    logic short_limit;
    logic long_limit;
    logic short_sell_restricted;
    logic set_full;
  } exposure_flags_t;

  // Products made before the loop, held through round W+4
  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] notional;  // quantity x unit notional
    logic [UNIT_NOTIONAL_WIDTH-1:0] unit_notional;  // |price| x multiplier
  } order_products_t;

  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] executed_notional;  // fill quantity x |price| x multiplier
    logic [NOTIONAL_WIDTH-1:0] live_notional;  // carried open quantity x unit notional
    logic [UNIT_NOTIONAL_WIDTH-1:0] live_unit_notional;  // |carried price| x multiplier
  } report_products_t;

  // Figures of one applied event for its audit record
  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] credit_after;
    logic [NOTIONAL_WIDTH-1:0] credit_before;
    logic signed [POSITION_WIDTH-1:0] position_after;
    logic signed [POSITION_WIDTH-1:0] position_before;
  } audit_figures_t;

  // REGISTER MAP (byte addresses, 32-bit registers)
  localparam int unsigned REG_ADDR_WIDTH = 12;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_CONTROL = 12'h004;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_STATUS = 12'h008;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_EPOCH = 12'h00C;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_COMMIT = 12'h010;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_KILL_GLOBAL = 12'h014;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_KILL_SESSION = 12'h018;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_KILL_ACCOUNT_INDEX = 12'h01C;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_KILL_ACCOUNT = 12'h020;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_REF_MAX_AGE_LO = 12'h024;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_REF_MAX_AGE_HI = 12'h028;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_TABLE_SELECT = 12'h040;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_TABLE_ROW = 12'h044;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_TABLE_COMMAND = 12'h048;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_TABLE_STATUS = 12'h04C;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_TABLE_DATA = 12'h080;  // 20 words, row bit 0 in word 0
  localparam int unsigned TABLE_DATA_WORDS = 20;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_SESSION_CONFIG = 12'h100;  // 32 sessions x 16 bytes
  localparam logic [REG_ADDR_WIDTH-1:0] REG_REASON_COUNT = 12'h400;  // 64 counters
  localparam logic [REG_ADDR_WIDTH-1:0] REG_REPORT_COUNT = 12'h500;  // 6 counters in 8 words
  localparam logic [REG_ADDR_WIDTH-1:0] REG_UNKNOWN_REPORTS = 12'h520;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_OVERFILLS = 12'h524;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_AUDIT_DROPS = 12'h528;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_WALKER_CANCELS = 12'h52C;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MALFORMED_REPORTS = 12'h530;

  localparam logic [31:0] GATE_ID = 32'h4552_4450;

  localparam int unsigned CONTROL_ENABLE = 0;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_DRAINING = 1;
  localparam int unsigned STATUS_WALKING = 2;
  localparam int unsigned STATUS_OPEN_BANK = 3;

  typedef enum logic [3:0] {
    COMMAND_READ  = 4'd1,
    COMMAND_WRITE = 4'd2,
    COMMAND_STAGE = 4'd3
  } table_command_e;

  localparam int unsigned TABLE_STATUS_BUSY = 0;
  localparam int unsigned TABLE_STATUS_ERROR = 1;

  // CONFIGURATION CLUSTER: register fields, register block to reference tables
  localparam int unsigned TABLE_ROW_WAY = 24;  // REG_TABLE_ROW bits 25:24, way of a hashed table
  localparam int unsigned SESSION_CONFIG_STRIDE = 16;  // bytes per session block
  localparam int unsigned SESSION_CONFIG_ENABLE = 'h0;  // bit 0
  localparam int unsigned SESSION_CONFIG_RATE = 'h4;
  localparam int unsigned SESSION_CONFIG_BURST = 'h8;

  // valid and commit are one-cycle pulses. The other fields hold until the matching done.
  typedef struct packed {
    logic [TABLE_DATA_WORDS*32-1:0] data;
    logic [23:0] row;
    table_e table_id;
    table_command_e command;
    logic commit;  // make the open staging bank active at the end of this phase-3 cycle
    logic valid;
  } table_request_t;

  // Every field is a flop output. Draining is given for both outcomes of a commit in the cycle
  // before, because the reference tables only see that commit one cycle late.
  typedef struct packed {
    logic [CONFIG_ROW_WIDTH-1:0] row;  // read row, the cycle after done
    logic draining;  // the active bank drains, if the banks kept their roles
    logic draining_after_commit;  // the bank that was open holds rows
    logic error;  // staging bank full, with done
    logic done;
  } table_reply_t;

  typedef struct packed {
    logic [REF_ROW_WIDTH-1:0] row;  // read row, with done
    logic done;
  } price_response_t;

  // CHECK CLUSTER: product checks to the check evaluator
  typedef struct packed {
    logic collar_outside;  // price beyond the collar bound on its own side
    logic lot_aligned;
    logic tick_aligned;
  } static_products_t;

  // LOOP: fill release f x U in carry-save form, made in L1 from the resolved entry
  // Loop sums of notionals are kept modulo 2^NOTIONAL_SUM_WIDTH, which holds every signed sum of
  // four 96-bit terms exactly.
  localparam int unsigned NOTIONAL_SUM_WIDTH = NOTIONAL_WIDTH + 4;

  typedef struct packed {
    logic [NOTIONAL_SUM_WIDTH-1:0] carry;
    logic [NOTIONAL_SUM_WIDTH-1:0] sum;
  } release_t;

  // LOOP: sums of the order's image in the position check, each gated by its own copy of the
  // round flags
  localparam int unsigned ORDER_IMAGE_SUMS = 16;

  // LOOP: report effect on the flags of its entry, for one outcome of an earlier order
  typedef struct packed {
    logic rewalk;  // a rejected cancel, so the walker starts another lap
    logic overfill;
    logic close;
    logic cancel_requested;
    logic cancel_pending;
    logic replace_pending;
    logic acknowledged;
    logic hit;
  } report_flags_t;

  // LOOP: reservation of the open order an event acts on, before and after the event
  // The notional after is base, less f x U when release is set, and at least floor when floored is
  // set. Only a fill can release, and only a released after can be floored. Increase bits compare
  // the after with the reservation just before the event, and the notional one holds only without
  // release.
  typedef struct packed {
    logic [NOTIONAL_WIDTH-1:0] notional_floor;
    logic notional_floored;
    logic notional_release;
    logic [NOTIONAL_WIDTH-1:0] notional_base;
    logic [NOTIONAL_WIDTH-1:0] notional_before;
    logic notional_increase;
    logic [QUANTITY_WIDTH-1:0] quantity_after;
    logic [QUANTITY_WIDTH-1:0] quantity_before;
    logic quantity_increase;
    logic sell;  // side of the entry, or of the order when it names none
    logic applies;  // the order matched its entry, or the report hit
  } reservation_t;

  // LOOP: per-way state of one set as an event sees it
  typedef struct packed {
    logic [WAYS-1:0] markable;  // valid, killed, no cancel requested or pending
    logic [WAYS-1:0] place;  // same account and instrument as the event
    logic [WAYS-1:0] match;  // same session and client order id as the event
    logic [WAYS-1:0] valid;
  } way_bits_t;

  // LOOP: how one final image of the round before covers a way of an event's set
  typedef struct packed {
    logic markable;
    logic place;
    logic match;
    logic valid;
    logic [WAY_WIDTH-1:0] way;
    logic covers;  // written or held by that event, in the event's set
  } image_bits_t;

  // ROUND ORDER
  // Inside a round the earlier arrival applies first, and the report lane wins a tie.
  function automatic logic report_goes_first(input event_kind_e order_kind,
                                             input logic [PHASE_WIDTH-1:0] order_phase,
                                             input event_kind_e report_kind,
                                             input logic [PHASE_WIDTH-1:0] report_phase);
    return report_kind != EVENT_NONE && (order_kind == EVENT_NONE || report_phase <= order_phase);
  endfunction

  // REPORT SLOT
  // Ingress, the walker and the register block each decide the report-slot grants from these
  // terms, so no grant crosses between them. While the slot flop is set the report ready is high,
  // so a valid report takes the slot.
  function automatic logic report_slot_available(input logic slot_idle_q, input logic open_q,
                                                 input logic report_valid);
    return slot_idle_q && open_q && !report_valid;
  endfunction

  // BUCKET USE
  // An order rejected with FRAMING, BAD_FIELD or GATE_DISABLED refills and writes neither bucket.
  // A disabled order can meet a state WRITE of its own round or the round before, whose bucket time
  // it would not see.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic uses_buckets(input lane_t lane);
    return lane.kind == EVENT_ORDER && !lane.framing_error && !lane.bad_field && !lane.disabled;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // WAY PICK
  // Way 0 stands when no bit is set, so callers that care check the bits themselves.
  function automatic logic [WAY_WIDTH-1:0] lowest_way(input logic [WAYS-1:0] ways);
    logic [WAY_WIDTH-1:0] lowest;
    lowest = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (ways[way]) lowest = WAY_WIDTH'(way);
    end
    return lowest;
  endfunction

  // The free way gets its own function because passing the inverted valid bits to lowest_way
  // changed how abc mapped the callers, with longer paths in the unit timing estimates.
  function automatic logic [WAY_WIDTH-1:0] lowest_free_way(input logic [WAYS-1:0] valid);
    logic [WAY_WIDTH-1:0] lowest;
    lowest = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!valid[way]) lowest = WAY_WIDTH'(way);
    end
    return lowest;
  endfunction

  // HASHES
  // XOR fold of the key into set-index chunks, starting at bit 0.
  function automatic logic [OPEN_SET_WIDTH-1:0] open_set_hash(
      input logic [SESSION_INDEX_WIDTH-1:0] session, input logic [COID_WIDTH-1:0] client_order_id);
    logic [SESSION_INDEX_WIDTH+COID_WIDTH-1:0] key;
    logic [OPEN_SET_WIDTH-1:0] folded;
    key = {session, client_order_id};
    folded = '0;
    for (int bit_index = 0; bit_index < SESSION_INDEX_WIDTH + COID_WIDTH; bit_index++) begin
      folded[bit_index%OPEN_SET_WIDTH] ^= key[bit_index];
    end
    return folded;
  endfunction

  function automatic logic [POSITION_SET_WIDTH-1:0] position_set_hash(
      input logic [ACCOUNT_FIELD_WIDTH-1:0] account,
      input logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument);
    logic [ACCOUNT_FIELD_WIDTH+INSTRUMENT_FIELD_WIDTH-1:0] key;
    logic [POSITION_SET_WIDTH-1:0] folded;
    key = {account, instrument};
    folded = '0;
    for (
        int bit_index = 0; bit_index < ACCOUNT_FIELD_WIDTH + INSTRUMENT_FIELD_WIDTH; bit_index++
    ) begin
      folded[bit_index%POSITION_SET_WIDTH] ^= key[bit_index];
    end
    return folded;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
