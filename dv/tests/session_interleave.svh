localparam int unsigned INTERLEAVE_SESSIONS = 32;
localparam int unsigned INTERLEAVE_SHORT_STALL = 18;  // longest stall that must never hold ingress
localparam int unsigned INTERLEAVE_RECOVERY = 24;  // ready cycles after each stall
localparam int unsigned INTERLEAVE_KILLED_LOW = 17;
localparam int unsigned INTERLEAVE_KILLED_HIGH = 31;

int unsigned interleave_sent[INTERLEAVE_SESSIONS];
int unsigned interleave_malformed[INTERLEAVE_SESSIONS];
bit interleave_running;
bit interleave_reports_held;  // the walker visits only windows without a report

// Session s refills (1 + s mod 8) / 1,024 token per ns up to 1 + s mod 4 tokens, and every third
// session is left wide open. At one order per window over 32 sessions, most sessions run dry now
// and then.
task automatic interleave_sessions();
  for (int unsigned session = 0; session < INTERLEAVE_SESSIONS; session++) begin
    if (session % 3 == 0) set_session(session, 1'b1, 32'hffff_ffff, 16'hffff);
    else
      set_session(session, 1'b1, 32'h0040_0000 * (1 + session % 8), 16'(1 + session % 4));
  end
  commit_and_drain();
endtask

// One order per window. Besides the library's random orders, some are one-beat records, wrong
// kinds or session fields of 32 and above whose low five bits name a live session.
function automatic void interleave_order();
  order_beat0_t beat0;
  order_beat1_t beat1;
  order_info_t info;
  int unsigned draw;
  draw = $urandom_range(99);
  info = random_new_terms();
  beat0 = make_order_beat0(ORDER_NEW, 8'(info.sell), 8'(info.session), 16'(info.account),
                           16'(info.instrument), info.id + 64'd5000);
  beat1 = make_order_beat1(info.price, info.quantity);
  if (draw < 4) begin
    interleave_sent[info.session]++;
    interleave_malformed[info.session]++;
    void'(send_order(beat0, beat1, FRAME_ONE_BEAT, 0, 0));
  end else if (draw < 7) begin
    beat0.kind = 8'($urandom_range(8'h4E, 8'h00));
    interleave_sent[info.session]++;
    interleave_malformed[info.session]++;
    void'(send_order(beat0, beat1, FRAME_NORMAL, 0, 0));
  end else if (draw < 10) begin
    beat0.session = 8'(info.session + 32 * $urandom_range(7, 1));
    void'(send_order(beat0, beat1, FRAME_NORMAL, 0, 0));
  end else begin
    void'(random_order(0));
  end
endfunction

// Egress held for exactly `length` cycles from a cycle of the given phase, then ready for
// INTERLEAVE_RECOVERY cycles. Changes are made at negative edges, so tready follows at the next
// rising edge.
task automatic interleave_stall(int unsigned length, int unsigned phase);
  @(negedge clk);
  while (phase_of(cycle + 1) != phase) @(negedge clk);
  u_egress_sink.stall = 1'b1;
  repeat (length) @(negedge clk);
  u_egress_sink.stall = 1'b0;
  repeat (INTERLEAVE_RECOVERY) @(negedge clk);
endtask

task automatic interleave_traffic();
  fork
    while (interleave_running) begin
      while (u_order_source.items.size() > 4 && interleave_running) @(posedge clk);
      interleave_order();
    end
    while (interleave_running) begin
      while ((u_report_source.items.size() > 2 || interleave_reports_held) && interleave_running)
        @(posedge clk);
      if (interleave_running) void'(random_report($urandom_range(PHASES - 1)));
    end
  join_none
endtask

task automatic test_session_interleave();
  longint unsigned stalls_before;
  longint unsigned long_stall_cycles;
  int unsigned silent;
  logic [31:0] cancels;

  start_gate();
  start_of_day(4, 4, 1);
  interleave_sessions();
  default_traffic();
  traffic.sessions = INTERLEAVE_SESSIONS;
  traffic.ids = 400;
  traffic.max_lots = 3;
  traffic.frame_error_percent = 8;
  traffic.bad_percent = 5;
  u_egress_sink.always_ready();
  u_audit_sink.always_ready();

  interleave_running = 1'b1;
  interleave_reports_held = 1'b0;
  interleave_traffic();
  wait_cycles(40);

  // EGRESS STALLS UP TO AND PAST THE SKID DEPTH
  // One order of two beats per window can put at most 2 + 2 * ceil(L / 4) beats in the skid
  // buffer over a stall of L cycles, so up to 18 cycles it keeps room for a whole order.
  stalls_before = order_stall_cycles;
  for (int unsigned length = 1; length <= INTERLEAVE_SHORT_STALL; length++)
    for (int unsigned phase = 0; phase < PHASES; phase++) interleave_stall(length, phase);
  if (order_stall_cycles != stalls_before)
    tb_error($sformatf("%0d order stall cycles under egress stalls of at most %0d cycles",
                       order_stall_cycles - stalls_before, INTERLEAVE_SHORT_STALL));

  // Ready every other cycle matches the inflow of one order per window exactly.
  for (int unsigned index = 0; index < 120; index++) begin
    @(negedge clk);
    u_egress_sink.stall = index % 2 == 0;
  end
  @(negedge clk);
  u_egress_sink.stall = 1'b0;

  // Longer stalls, with two high sessions killed and their open orders cancelled by the walker,
  // which gets its slots because reports are held back meanwhile.
  interleave_reports_held = 1'b1;
  reg_write(REG_KILL_SESSION, (32'd1 << INTERLEAVE_KILLED_LOW) | (32'd1 << INTERLEAVE_KILLED_HIGH));
  stalls_before = order_stall_cycles;
  for (int unsigned length = 26; length <= 34; length += 8)
    for (int unsigned phase = 0; phase < PHASES; phase += 2) interleave_stall(length, phase);
  wait_status_clear(STATUS_WALKING);
  reg_write(REG_KILL_SESSION, 32'd0);
  interleave_reports_held = 1'b0;
  long_stall_cycles = order_stall_cycles - stalls_before;
  reg_read(REG_WALKER_CANCELS, cancels);

  interleave_running = 1'b0;
  drain();
  final_checks();

  silent = 0;
  foreach (interleave_sent[session]) if (interleave_sent[session] == 0) silent++;
  tb_note($sformatf(
          "interleave: %0d of %0d sessions took no malformed or one-beat record; %0d order stall cycles under stalls of 26 and 34 cycles; %0d gate cancels",
          silent, INTERLEAVE_SESSIONS, long_stall_cycles, cancels));
  if (model.reason_count(int'(REASON_SESSION_RATE)) == 0) tb_error("no session ran out of tokens");
  if (model.reason_count(int'(REASON_KILL_SESSION)) == 0) tb_error("no order met a session kill");
endtask
