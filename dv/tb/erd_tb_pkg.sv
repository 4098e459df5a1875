package erd_tb_pkg;
  import erd_pkg::*;

  // SHARED STATE
  // The cycle counter is advanced with a nonblocking assignment on every rising edge, so a process
  // woken by that edge still reads the number of the cycle that the edge ends.
  longint unsigned cycle;
  longint unsigned open_cycle;
  bit streams_open;
  string test_name;

  erd_model_pkg::erd_ref_model model;

  // ERROR ACCOUNTING
  localparam int unsigned PRINTED_ERRORS = 200;
  localparam int unsigned PRINTED_PER_KIND = 10;
  localparam int unsigned KIND_CHARACTERS = 24;
  int unsigned errors;
  int unsigned errors_by_kind[string];
  bit verbose;

  // Messages are grouped by their first words so that one flood does not hide other faults.
  function automatic void tb_error(string message);
    string kind;
    kind = message.len() > KIND_CHARACTERS ? message.substr(0, KIND_CHARACTERS - 1) : message;
    for (int index = 0; index < kind.len(); index++) begin
      if (kind[index] == "\n") begin
        kind = kind.substr(0, index - 1);
        break;
      end
    end
    errors++;
    if (!errors_by_kind.exists(kind)) errors_by_kind[kind] = 0;
    errors_by_kind[kind]++;
    if (errors <= PRINTED_ERRORS && errors_by_kind[kind] <= PRINTED_PER_KIND)
      $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic void error_summary();
    foreach (errors_by_kind[kind]) $display("  %6d x %s...", errors_by_kind[kind], kind);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void tb_debug(string message);
    if (verbose) $display("[%0d] %s", cycle, message);
  endfunction

  function automatic int unsigned phase_of(longint unsigned at);
    return int'((at - open_cycle) % 64'(PHASES));
  endfunction

  // AXI4-LITE RESPONSES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    longint unsigned cycle;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    bit exact;
    bit settles;  // a state-table command, settled by the model at its response
    bit walk_due;  // a STATUS read that must show a walk
    erd_model_pkg::read_expect_t read;
  } axil_expect_t;

  axil_expect_t write_expect_q[$];
  axil_expect_t read_expect_q[$];

  longint unsigned report_windows[$];  // window index of every report since the streams opened

  // MEASUREMENTS
  longint unsigned order_stall_cycles;
  longint unsigned report_stall_cycles;
  longint unsigned ref_stall_cycles;
  longint unsigned orders_seen;
  longint unsigned reports_seen;
  longint unsigned refs_seen;
  logic [63:0] last_reference_tod;
  longint unsigned verdicts_seen;
  longint unsigned egress_records_seen;
  longint unsigned gate_cancels_seen;
  longint unsigned audit_records_seen;
  longint unsigned audit_records_missing;
  longint unsigned audit_cancels_seen;
  longint unsigned audit_unexplained_gaps;

  function automatic void clear_measurements();
    order_stall_cycles = 0;
    report_stall_cycles = 0;
    ref_stall_cycles = 0;
  endfunction

  // RECORD BUILDERS
  function automatic order_beat0_t make_order_beat0(
      logic [7:0] order_type, logic [7:0] side, logic [7:0] session, logic [15:0] account,
      logic [15:0] instrument, logic [63:0] client_order_id);
    order_beat0_t beat;
    beat = '0;
    beat.kind = KIND_ORDER;
    beat.order_type = order_type;
    beat.side = side;
    beat.session = session;
    beat.account = account;
    beat.instrument = instrument;
    beat.client_order_id = client_order_id;
    beat.client_data = {$urandom, $urandom, $urandom, $urandom};
    return beat;
  endfunction

  function automatic order_beat1_t make_order_beat1(logic signed [PRICE_WIDTH-1:0] price,
                                                    logic [31:0] quantity);
    order_beat1_t beat;
    beat.price = price;
    beat.reserved = 24'($urandom);
    beat.quantity = quantity;
    beat.client_data = {$urandom, $urandom, $urandom, $urandom, $urandom};
    return beat;
  endfunction

  function automatic report_beat_t make_report(
      logic [7:0] report_type, logic [7:0] request, logic [7:0] session, logic [15:0] account,
      logic [15:0] instrument, logic [63:0] client_order_id, logic signed [PRICE_WIDTH-1:0] price,
      logic [31:0] quantity);
    report_beat_t beat;
    beat.kind = KIND_REPORT;
    beat.report_type = report_type;
    beat.request = request;
    beat.session = session;
    beat.account = account;
    beat.instrument = instrument;
    beat.client_order_id = client_order_id;
    beat.price = price;
    beat.reserved = 8'($urandom);
    beat.quantity = quantity;
    beat.exchange_data = {$urandom, 16'($urandom)};
    return beat;
  endfunction

  function automatic ref_beat_t make_ref(logic [15:0] instrument,
                                         logic signed [PRICE_WIDTH-1:0] price, bit clear);
    ref_beat_t beat;
    beat = '0;
    beat.kind = KIND_REF_PRICE;
    beat.flags[REF_FLAG_CLEAR] = clear;
    beat.instrument = instrument;
    beat.price = price;
    return beat;
  endfunction

  // CONFIGURATION ROW BUILDERS
  function automatic logic [TICK_RECIP_WIDTH-1:0] tick_reciprocal(logic [31:0] size);
    logic [TICK_RECIP_WIDTH:0] one;
    if (size == 0) return '0;
    one = 1;
    one = one << TICK_RECIP_SHIFT;
    return TICK_RECIP_WIDTH'((one + (TICK_RECIP_WIDTH + 1)'(size) - 1) / (TICK_RECIP_WIDTH + 1)'(size));
  endfunction

  function automatic logic [LOT_RECIP_WIDTH-1:0] lot_reciprocal(logic [31:0] size);
    logic [LOT_RECIP_WIDTH:0] one;
    if (size == 0) return '0;
    one = 1;
    one = one << LOT_RECIP_SHIFT;
    return LOT_RECIP_WIDTH'((one + (LOT_RECIP_WIDTH + 1)'(size) - 1) / (LOT_RECIP_WIDTH + 1)'(size));
  endfunction

  function automatic instrument_row_t make_instrument(
      logic [23:0] multiplier, logic [31:0] tick_size, logic [31:0] lot_size);
    instrument_row_t row;
    row = '0;
    row.valid = 1'b1;
    row.multiplier = multiplier;
    row.tick_size = tick_size;
    row.tick_recip = tick_reciprocal(tick_size);
    row.lot_size = lot_size;
    row.lot_recip = lot_reciprocal(lot_size);
    row.collar_bps = 1'b0;
    row.collar_buy = 32'sh7fff_ffff;
    row.collar_sell = 32'sh7fff_ffff;
    return row;
  endfunction

  function automatic account_row_t make_account(logic [2:0] account_class);
    account_row_t row;
    row.valid = 1'b1;
    row.account_class = account_class;
    row.max_quantity = 32'hffff_ffff;
    row.max_notional = 64'hffff_ffff_ffff_ffff;
    row.credit_limit = {NOTIONAL_WIDTH{1'b1}};
    row.long_limit = 48'h7fff_ffff_ffff;
    row.short_limit = 48'h7fff_ffff_ffff;
    row.rate = 32'hffff_ffff;
    row.burst = 16'hffff;
    return row;
  endfunction

  function automatic ref_row_t make_ref_row(logic signed [PRICE_WIDTH-1:0] price,
                                            logic [63:0] stamp);
    ref_row_t row;
    row.valid = 1'b1;
    row.price = price;
    row.stamp = stamp;
    return row;
  endfunction

  // The result is unsigned because the magnitude of the most negative price (-2^39) does not fit
  // a signed price.
  function automatic logic [PRICE_WIDTH-1:0] abs_price(logic signed [PRICE_WIDTH-1:0] price);
    return price < 0 ? -price : price;
  endfunction

endpackage
