module erd_exposure_tb;
  import erd_pkg::*;
  import erd_exposure_model_pkg::*;
  import erd_exposure_model_stim_pkg::*;

  // Records and rows are built whole and read in part.
  // verilator lint_off UNUSEDSIGNAL

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 5;
  localparam int FIRST_WINDOW = INIT_ROWS / PHASES + 2;  // first window after init
  localparam int DRAIN_WINDOWS = 8;
  localparam int RANDOM_WINDOWS = 3000;
  localparam int SEEDS = 3;
  localparam int unsigned SEED_LIST[SEEDS] = '{32'd1, 32'd7, 32'd2024};
  localparam int RESET_WINDOWS = 300;  // random windows before and after the reset in mid-traffic
  localparam int unsigned RESET_SEED = 32'd99;
  localparam int MAX_FAIL_PRINTS = 60;
  localparam int ROW_WIDTH = TABLE_DATA_WORDS * 32;

  // CLOCK AND RESET
  logic clk;
  // verilator lint_off SYNCASYNCNET
  logic rst_n = 1'b0;  // bound checkers sample the asynchronous reset in disable iff
  // verilator lint_on SYNCASYNCNET
  initial clk = 1'b0;
  always #(CLOCK_HALF_PERIOD) clk = ~clk;

  // DUT
  lane_t order_w2 = LANE_IDLE;
  lane_t order_w3 = LANE_IDLE;
  lane_t order_w4 = LANE_IDLE;
  lane_t report_w2 = LANE_IDLE;
  lane_t report_w3 = LANE_IDLE;
  lane_t report_w4 = LANE_IDLE;
  logic init_active = 1'b0;
  logic [INIT_ROW_WIDTH-1:0] init_row = '0;
  instrument_row_t instrument_w2 = '0;
  account_row_t account_w2 = '0;
  report_products_t products_w4 = '0;
  reservation_t order_reservation_l2 = '0;
  reservation_t report_reject_l2 = '0;
  reservation_t report_accept_l2 = '0;
  logic same_entry_l2 = 1'b0;
  release_t release_l2 = '0;
  logic [TOKEN_WIDTH:0] refill_l1 = '0;
  logic accept_l4 = 1'b0;
  logic [ROW_WIDTH-1:0] write_row_q = '0;

  exposure_flags_t flags_l3;
  logic [TOD_WIDTH-1:0] bucket_time_w3;
  audit_figures_t order_figures_l5;
  audit_figures_t report_figures_l5;
  logic read_valid_l5;
  logic [ACCOUNT_STATE_WIDTH-1:0] read_row_l5;

  erd_exposure dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .ingress_all_order_w2            (order_w2),
      .ingress_all_order_w3            (order_w3),
      .ingress_all_order_w4            (order_w4),
      .ingress_all_report_w2           (report_w2),
      .ingress_all_report_w3           (report_w3),
      .ingress_all_report_w4           (report_w4),
      .regs_all_init_active_q          (init_active),
      .regs_all_init_row_q             (init_row),
      .tables_all_order_instrument_w2  (instrument_w2),
      .tables_all_order_account_w2     (account_w2),
      .mul_all_report_products_w4      (products_w4),
      .otable_expo_order_reservation_l2(order_reservation_l2),
      .otable_expo_report_reject_l2    (report_reject_l2),
      .otable_expo_report_accept_l2    (report_accept_l2),
      .otable_expo_same_entry_l2       (same_entry_l2),
      .otable_expo_release_l2          (release_l2),
      .kill_expo_refill_l1             (refill_l1),
      .expo_kill_bucket_time_w3        (bucket_time_w3),
      .eval_expo_accept_l4             (accept_l4),
      .regs_state_write_row_q          (write_row_q),
      .expo_eval_flags_l3              (flags_l3),
      .expo_audit_order_figures_l5     (order_figures_l5),
      .expo_audit_report_figures_l5    (report_figures_l5),
      .expo_regs_read_valid_l5         (read_valid_l5),
      .expo_regs_read_row_l5           (read_row_l5)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  int model_failed = 0;
  int orders_checked = 0;
  int reports_checked = 0;
  int reads_checked = 0;
  int reason_counts[int];

  function automatic void check(input bit ok, input int window, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_FAIL_PRINTS) $display("FAIL window %0d: %s", window, what);
    end
  endfunction

  // WINDOW PLAN
  // Everything the unit is given for one window's events, and what it must answer.
  typedef struct {
    lane_t order;
    lane_t report;
    instrument_row_t instrument;
    account_row_t account;
    report_products_t products;
    reservation_t order_reservation;
    reservation_t report_reject;
    reservation_t report_accept;
    logic same_entry;
    release_t release_pair;
    logic [TOKEN_WIDTH:0] refill;
    logic accept;
    logic [ROW_WIDTH-1:0] write_row;
    reason_e reason;
    exposure_flags_t flags;
    bit compare_flags;
    audit_figures_t order_figures;
    bit check_order_figures;
    bit order_credit_exact;
    audit_figures_t report_figures;
    bit check_report_figures;
    bit report_credit_exact;
    bit check_bucket_time;
    logic [TOD_WIDTH-1:0] bucket_time;
    bit read_expected;
    logic [ACCOUNT_STATE_WIDTH-1:0] read_row;
    bit read_position;
    string order_label;
    string report_label;
  } window_t;

  typedef logic [TOD_WIDTH-1:0] bucket_times_t[ACCOUNTS];

  window_t windows[int];
  bucket_times_t snapshots[int];
  erd_exposure_model model;
  erd_exposure_scenarios scenarios;
  erd_exposure_random generator;
  string model_failures[$];
  bit trace = 1'b0;

  function automatic string reservation_text(input reservation_t reservation);
    return $sformatf(
        "applies %0b sell %0b Q %0d->%0d inc %0b R 0x%0h base 0x%0h rel %0b floor %0b:0x%0h inc %0b",
        reservation.applies,
        reservation.sell,
        reservation.quantity_before,
        reservation.quantity_after,
        reservation.quantity_increase,
        reservation.notional_before,
        reservation.notional_base,
        reservation.notional_release,
        reservation.notional_floored,
        reservation.notional_floor,
        reservation.notional_increase
    );
  endfunction

  function automatic string lane_text(input lane_t record);
    case (record.kind)
      EVENT_ORDER:
      return $sformatf(
          "order type %0d side %0d session %0d account %0d instrument %0d id 0x%0h q %0d p %0d tod %0d phase %0d%s%s",
          record.event_type,
          record.side,
          record.session,
          record.account,
          record.instrument,
          record.client_order_id,
          record.quantity,
          longint'(record.price),
          record.tod,
          record.arrival_phase,
          record.framing_error ? " framing" : "",
          record.bad_field ? " bad field" : ""
      );
      EVENT_REPORT:
      return $sformatf(
          "report type %0d request %0d session %0d account %0d instrument %0d id 0x%0h q %0d p %0d phase %0d%s%s",
          record.event_type,
          record.request,
          record.session,
          record.account,
          record.instrument,
          record.client_order_id,
          record.quantity,
          longint'(record.price),
          record.arrival_phase,
          record.framing_error ? " framing" : "",
          record.bad_field ? " bad field" : ""
      );
      EVENT_ACCESS:
      return $sformatf(
          "access table %0d row %0d way %0d write %0b",
          record.access.table_id,
          record.access.row,
          record.access.way,
          record.access.write
      );
      default: return "none";
    endcase
  endfunction

  function automatic void trace_window(input int window, input window_t plan);
    if (!trace) return;
    $display("window %0d: %s", window, lane_text(plan.order));
    $display("  %s", lane_text(plan.report));
    if (plan.order.kind == EVENT_ORDER)
      $display(
          "  order '%s' reason 0x%02h accept %0b flags %07b refill 0x%0h same entry %0b",
          plan.order_label,
          plan.reason,
          plan.accept,
          plan.flags,
          plan.refill,
          plan.same_entry
      );
    $display("  order reservation   %s", reservation_text(plan.order_reservation));
    $display("  report reject       %s", reservation_text(plan.report_reject));
    $display("  report accept       %s", reservation_text(plan.report_accept));
    $display("  release 0x%0h executed 0x%0h", plan.release_pair.sum + plan.release_pair.carry,
             plan.products.executed_notional);
  endfunction

  function automatic window_t idle_window();
    window_t plan;
    plan.order = LANE_IDLE;
    plan.report = LANE_IDLE;
    plan.instrument = '0;
    plan.account = '0;
    plan.products = '0;
    plan.order_reservation = '0;
    plan.report_reject = '0;
    plan.report_accept = '0;
    plan.same_entry = 1'b0;
    plan.release_pair = '0;
    plan.refill = '0;
    plan.accept = 1'b0;
    plan.write_row = '0;
    plan.reason = REASON_NONE;
    plan.flags = '0;
    plan.compare_flags = 1'b0;
    plan.order_figures = '0;
    plan.check_order_figures = 1'b0;
    plan.order_credit_exact = 1'b0;
    plan.report_figures = '0;
    plan.check_report_figures = 1'b0;
    plan.report_credit_exact = 1'b0;
    plan.check_bucket_time = 1'b0;
    plan.bucket_time = '0;
    plan.read_expected = 1'b0;
    plan.read_row = '0;
    plan.read_position = 1'b0;
    plan.order_label = "";
    plan.report_label = "";
    return plan;
  endfunction

  function automatic window_t window_at(input int window);
    if (windows.exists(window)) return windows[window];
    return idle_window();
  endfunction

  // ORDER-TABLE RESERVATIONS
  // The reservation an order or report hands the unit, built from the model's entries before and
  // after the event.
  function automatic reservation_t plain_reservation(input bit applies, input bit sell,
                                                     input order_entry_t before_entry,
                                                     input order_entry_t after_entry);
    reservation_t reservation = '0;
    reservation.sell = sell;
    if (!applies) return reservation;
    reservation.applies = 1'b1;
    reservation.quantity_before = QUANTITY_WIDTH'(reserved_quantity(before_entry));
    reservation.quantity_after = QUANTITY_WIDTH'(reserved_quantity(after_entry));
    reservation.quantity_increase = reserved_quantity(after_entry) >
        reserved_quantity(before_entry);
    reservation.notional_before = NOTIONAL_WIDTH'(reserved_notional(before_entry));
    reservation.notional_base = NOTIONAL_WIDTH'(reserved_notional(after_entry));
    reservation.notional_increase = reserved_notional(after_entry) >
        reserved_notional(before_entry);
    return reservation;
  endfunction

  // A fill leaves live N - f x U, at least 0, and at least the requested N while a replace is
  // still pending after it.
  function automatic reservation_t fill_reservation(
      input bit sell, input order_entry_t before_entry, input order_entry_t after_entry);
    reservation_t reservation = plain_reservation(1'b1, sell, before_entry, after_entry);
    reservation.notional_base = before_entry.live.open_notional;
    reservation.notional_release = 1'b1;
    reservation.notional_floored = 1'b1;
    reservation.notional_floor =
        after_entry.valid && after_entry.replace_pending ? after_entry.requested.open_notional : '0;
    reservation.notional_increase = 1'b0;
    return reservation;
  endfunction

  function automatic reservation_t report_reservation(input order_entry_t before_entry,
                                                      input report_effect_t effect);
    if (!effect.hit) return '0;
    if (effect.fill) return fill_reservation(before_entry.side, before_entry, effect.after);
    return plain_reservation(1'b1, before_entry.side, before_entry, effect.after);
  endfunction

  // The carry-save pair is split at random so the unit must add both halves.
  function automatic release_t split_release(input wide_t product);
    release_t pair;
    logic [NOTIONAL_SUM_WIDTH-1:0] carry = NOTIONAL_SUM_WIDTH'({
      $urandom(), $urandom(), $urandom(), $urandom()
    });
    pair.carry = carry;
    pair.sum   = NOTIONAL_SUM_WIDTH'(product) - carry;
    return pair;
  endfunction

  function automatic report_products_t products_of(input lane_t report);
    report_products_t products = '0;
    wide_t unit_notional = model.unit_notional_of(report.price, int'(report.instrument));
    products.executed_notional = NOTIONAL_WIDTH'(wide_t'(report.quantity) * unit_notional);
    products.live_notional = NOTIONAL_WIDTH'(wide_t'(report.quantity) * unit_notional);
    products.live_unit_notional = UNIT_NOTIONAL_WIDTH'(unit_notional);
    return products;
  endfunction

  function automatic bit same_order_key(input lane_t first, input lane_t second);
    return first.session == second.session && first.client_order_id == second.client_order_id;
  endfunction

  // MODEL STEPS
  function automatic void record_report(ref window_t plan, input report_result_t result,
                                        input report_effect_t effect, input step_t step);
    if (result.hit != effect.hit || (result.hit && result.entry_after !== effect.after)) begin
      model_failed++;
      model_failures.push_back($sformatf(
                               "%s: report effect differs from its reservation", step.label));
    end
    plan.check_report_figures = result.hit;
    plan.report_figures = result.figures;
    plan.report_credit_exact = result.figures_exact;
    plan.report_label = step.label;
    reports_checked += result.hit;
  endfunction

  function automatic void record_order(ref window_t plan, input order_result_t result,
                                       input step_t step);
    plan.accept = result.reason == REASON_NONE;
    plan.reason = result.reason;
    plan.refill = result.refill;
    plan.flags = result.flags;
    plan.compare_flags = step.static_reason == REASON_NONE && result.order_flags == '0;
    plan.check_order_figures = step.static_reason == REASON_NONE ||
        step.static_reason > REASON_UNKNOWN_INSTRUMENT;
    plan.order_figures = result.figures;
    plan.order_credit_exact = result.figures_exact;
    plan.order_label = step.label;
    if (reason_counts.exists(int'(result.reason))) reason_counts[int'(result.reason)]++;
    else reason_counts[int'(result.reason)] = 1;
    orders_checked++;
  endfunction

  function automatic void hand(input step_t step, input order_result_t order_result,
                               input report_result_t report_result);
    string failures[$];
    hand_check(failures, model, step, order_result, report_result);
    foreach (failures[index]) begin
      model_failed++;
      model_failures.push_back(failures[index]);
    end
  endfunction

  // Applies one window's steps to the model in order and fills in the plan.
  function automatic window_t plan_steps(input step_t steps[$], input int window);
    window_t plan = idle_window();
    int order_index = -1;
    int report_index = -1;
    bit report_first;
    order_result_t order_result;
    report_result_t report_result;
    report_effect_t effect;
    report_effect_t accept_effect;
    report_effect_t reject_effect;
    order_entry_t report_entry;
    order_entry_t order_entry;
    order_entry_t accepted_entry;
    order_entry_t ordered;

    effect = '0;
    accept_effect = '0;
    reject_effect = '0;
    report_entry = '0;
    foreach (steps[index]) begin
      if (steps[index].kind == STEP_ORDER) order_index = index;
      else if (steps[index].kind != STEP_IDLE) report_index = index;
    end
    report_first = report_index >= 0 && (order_index < 0 || report_index < order_index);
    if (report_index >= 0 && order_index >= 0 &&
        report_first != (steps[report_index].record.arrival_phase <=
                         steps[order_index].record.arrival_phase)) begin
      model_failed++;
      model_failures.push_back($sformatf("%s: steps out of arrival order", steps[0].label));
    end
    if (order_index >= 0) begin
      plan.order = steps[order_index].record;
      if (int'(plan.order.account) < ACCOUNTS)
        plan.account = model.accounts[int'(plan.order.account)];
      if (int'(plan.order.instrument) < INSTRUMENTS)
        plan.instrument = model.instruments[int'(plan.order.instrument)];
      if (int'(plan.order.account) < ACCOUNTS) begin
        plan.check_bucket_time = 1'b1;
        if (snapshots.exists(window - 2))
          plan.bucket_time = snapshots[window-2][int'(plan.order.account)];
      end
    end
    if (report_index >= 0) plan.report = steps[report_index].record;

    // Report lane first
    if (report_first) begin
      step_t step = steps[report_index];
      if (step.kind == STEP_ACCESS) begin
        plan.write_row = step.write_row;
        plan.read_row = model.apply_access(step.record, step.write_row);
        plan.read_expected = !step.record.access.write;
        plan.read_position = step.record.access.table_id == TABLE_POSITION;
      end else begin
        report_entry = model.entry_named(step.record);
        effect = model.report_effect(report_entry, step.record);
        plan.products = products_of(step.record);
        plan.report_reject = report_reservation(report_entry, effect);
        plan.report_accept = plan.report_reject;
        plan.release_pair = split_release(effect.fill_release);
        report_result = model.apply_report(step.record);
        record_report(plan, report_result, effect, step);
        hand(step, empty_order_result(), report_result);
      end
    end

    // Order lane
    if (order_index >= 0) begin
      step_t step = steps[order_index];
      bit is_new = step.record.event_type == ORDER_NEW;
      order_entry = model.entry_named(step.record);
      ordered = model.order_effect(order_entry, step.record);
      // The order table takes the report's starting point over only for a replace. A cancel moves
      // no reservation, so it is given as seen after the report.
      plan.same_entry = report_first && effect.hit && step.record.event_type == ORDER_REPLACE &&
          same_order_key(step.record, plan.report) && same_place(order_entry, step.record);
      if (plan.same_entry) begin
        plan.order_reservation = effect.fill ?
            fill_reservation(report_entry.side, report_entry, ordered) :
            plain_reservation(1'b1, report_entry.side, report_entry, ordered);
        plan.order_reservation.quantity_increase = reserved_quantity(ordered) >
            reserved_quantity(order_entry);
        if (!effect.fill)
          plan.order_reservation.notional_increase = reserved_notional(
              ordered
          ) > reserved_notional(
              order_entry
          );
      end else if (is_new) begin
        plan.order_reservation = plain_reservation(1'b1, step.record.side == SIDE_SELL, '0,
                                                   model.order_effect('0, step.record));
      end else begin
        plan.order_reservation = plain_reservation(
            same_place(
                order_entry, step.record
            ),
            same_place(
                order_entry, step.record
            ) ? order_entry.side : step.record.side == SIDE_SELL,
            order_entry,
            ordered
        );
      end

      // A report after the order sees one entry if the order is accepted and another if not.
      if (report_index > order_index && steps[report_index].kind == STEP_REPORT) begin
        step_t later = steps[report_index];
        report_entry   = model.entry_named(later.record);
        accepted_entry = report_entry;
        if (same_order_key(step.record, later.record)) begin
          if (is_new && !report_entry.valid) accepted_entry = ordered;
          else if (!is_new && same_place(order_entry, step.record)) accepted_entry = ordered;
        end
        accept_effect = model.report_effect(accepted_entry, later.record);
        reject_effect = model.report_effect(report_entry, later.record);
        plan.report_accept = report_reservation(accepted_entry, accept_effect);
        plan.report_reject = report_reservation(report_entry, reject_effect);
        plan.release_pair = split_release(
            accept_effect.hit ? accept_effect.fill_release : reject_effect.fill_release);
        plan.products = products_of(later.record);
      end

      order_result = model.apply_order(step.record, step.static_reason, step.session_rate);
      record_order(plan, order_result, step);
      hand(step, order_result, empty_report_result());
    end

    // Report lane after the order
    if (report_index > order_index && order_index >= 0) begin
      step_t step = steps[report_index];
      if (step.kind == STEP_ACCESS) begin
        plan.write_row = step.write_row;
        plan.read_row = model.apply_access(step.record, step.write_row);
        plan.read_expected = !step.record.access.write;
        plan.read_position = step.record.access.table_id == TABLE_POSITION;
      end else begin
        report_result = model.apply_report(step.record);
        record_report(plan, report_result, plan.accept ? accept_effect : reject_effect, step);
        hand(step, empty_order_result(), report_result);
      end
    end

    for (int account = 0; account < ACCOUNTS; account++)
    snapshots[window][account] = model.account_states[account].bucket_time;
    return plan;
  endfunction

  // STEP SOURCE
  // Directed scenarios, a state sweep, random windows on each seed and a sweep. Then random
  // traffic that a reset cuts, and after it a sweep of the cleared tables, one scenario, random
  // windows and a last sweep.
  typedef enum {
    SOURCE_DIRECTED,
    SOURCE_SWEEP,
    SOURCE_RANDOM,
    SOURCE_LAST_SWEEP,
    SOURCE_BEFORE_RESET,
    SOURCE_RESET,
    SOURCE_AFTER_RESET,
    SOURCE_AFTER_RESET_RANDOM,
    SOURCE_FINAL_SWEEP,
    SOURCE_DONE
  } source_e;

  source_e source = SOURCE_DIRECTED;
  int scenario = 0;
  int seed_index = 0;
  int random_left = 0;
  int random_limit = RANDOM_WINDOWS;
  step_t pending[$];

  function automatic void start_random(input int count, input int unsigned seed);
    random_left = count;
    void'($urandom(seed));
  endfunction

  function automatic void next_steps(ref step_t steps[$]);
    steps.delete();
    while (pending.size() == 0 && source != SOURCE_DONE && source != SOURCE_RESET) begin
      case (source)
        SOURCE_DIRECTED: begin
          if (scenario < SCENARIOS) begin
            scenarios.build(scenario++);
          end else begin
            scenarios.sweep();
            source = SOURCE_SWEEP;
          end
          pending = scenarios.steps;
        end
        SOURCE_SWEEP: begin
          source = SOURCE_RANDOM;
          seed_index = 0;
          start_random(random_limit, SEED_LIST[0]);
        end
        SOURCE_RANDOM, SOURCE_BEFORE_RESET, SOURCE_AFTER_RESET_RANDOM: begin
          if (random_left > 0) begin
            generator.next_window(steps);
            random_left--;
            return;
          end
          if (source == SOURCE_RANDOM && ++seed_index < SEEDS) begin
            start_random(random_limit, SEED_LIST[seed_index]);
          end else begin
            scenarios.sweep();
            pending = scenarios.steps;
            if (source == SOURCE_RANDOM) source = SOURCE_LAST_SWEEP;
            else if (source == SOURCE_BEFORE_RESET) source = SOURCE_RESET;
            else source = SOURCE_FINAL_SWEEP;
            if (source == SOURCE_RESET) pending.delete();
          end
        end
        SOURCE_LAST_SWEEP: begin
          source = SOURCE_BEFORE_RESET;
          start_random(RESET_WINDOWS, RESET_SEED);
        end
        SOURCE_AFTER_RESET: begin
          scenarios.build(0);
          pending = scenarios.steps;
          source  = SOURCE_AFTER_RESET_RANDOM;
          start_random(RESET_WINDOWS, RESET_SEED + 1);
        end
        default: source = SOURCE_DONE;
      endcase
    end
    if (pending.size() == 0) return;
    steps.push_back(pending.pop_front());
    while (pending.size() > 0 && pending[0].same_window) steps.push_back(pending.pop_front());
  endfunction

  // PHASE AND ROUND
  // The unit starts at phase 0 in the cycle that begins with the edge at which reset is released.
  int phase = 0;
  int round = 0;

  task automatic drive_cycle();
    window_t plan;
    case (phase)
      0: begin
        if (round - 2 >= FIRST_WINDOW) begin
          step_t steps[$];
          next_steps(steps);
          windows[round-2] = plan_steps(steps, round - 2);
          trace_window(round - 2, windows[round-2]);
        end
        plan = window_at(round - 2);
        order_w2 <= plan.order;
        report_w2 <= plan.report;
        instrument_w2 <= plan.instrument;
        account_w2 <= plan.account;
        if (plan.report.kind == EVENT_ACCESS && plan.report.access.write)
          write_row_q <= plan.write_row;
        plan = window_at(round - 3);
        order_w3  <= plan.order;
        report_w3 <= plan.report;
        plan = window_at(round - 4);
        order_w4 <= plan.order;
        report_w4 <= plan.report;
        products_w4 <= plan.products;
        accept_l4 <= window_at(round - 5).accept;
      end
      1: refill_l1 <= window_at(round - 4).refill;
      2: begin
        plan = window_at(round - 4);
        order_reservation_l2 <= plan.order_reservation;
        report_reject_l2 <= plan.report_reject;
        report_accept_l2 <= plan.report_accept;
        same_entry_l2 <= plan.same_entry;
        release_l2 <= plan.release_pair;
      end
      default: ;
    endcase
    init_active <= round * PHASES + phase < INIT_ROWS;
    init_row <= INIT_ROW_WIDTH'(round * PHASES + phase);
  endtask

  // CHECKS
  function automatic string figures_text(input audit_figures_t figures);
    return $sformatf(
        "position %0d -> %0d, credit 0x%0h -> 0x%0h",
        longint'(figures.position_before),
        longint'(figures.position_after),
        figures.credit_before,
        figures.credit_after
    );
  endfunction

  function automatic void check_figures(input int window, input string kind, input string label,
                                        input audit_figures_t seen, input audit_figures_t expected,
                                        input bit credit_exact);
    bit ok = seen.position_before == expected.position_before &&
        seen.position_after == expected.position_after;
    if (credit_exact)
      ok &= seen.credit_before == expected.credit_before &&
          seen.credit_after == expected.credit_after;
    check(ok, window, $sformatf(
          "%s figures of '%s': seen %s, expected %s",
          kind,
          label,
          figures_text(
              seen
          ),
          figures_text(
              expected
          )
          ));
  endfunction

  task automatic sample_cycle();
    window_t plan;
    case (phase)
      1: begin
        plan = window_at(round - 5);
        check(read_valid_l5 == plan.read_expected, round - 5, $sformatf(
              "read valid %0b, expected %0b", read_valid_l5, plan.read_expected));
        if (plan.read_expected && read_valid_l5) begin
          reads_checked++;
          // A freed position way has only its valid bit defined.
          if (plan.read_position)
            check(
                plan.read_row[0] ?
                      read_row_l5[POSITION_ENTRY_WIDTH-1:0] ==
                      plan.read_row[POSITION_ENTRY_WIDTH-1:0] : !read_row_l5[0],
                round - 5, $sformatf(
                "position row 0x%0h at set %0d way %0d, expected 0x%0h",
                read_row_l5[POSITION_ENTRY_WIDTH-1:0],
                plan.report.access.row,
                plan.report.access.way,
                plan.read_row[POSITION_ENTRY_WIDTH-1:0]
                ));
          else
            check(read_row_l5 == plan.read_row, round - 5, $sformatf(
                  "account state row 0x%0h of account %0d, expected 0x%0h",
                  read_row_l5,
                  plan.report.access.row,
                  plan.read_row
                  ));
        end
      end
      2: begin
        plan = window_at(round - 3);
        if (plan.check_bucket_time)
          check(bucket_time_w3 == plan.bucket_time, round - 3, $sformatf(
                "bucket time 0x%0h of account %0d for '%s', expected 0x%0h",
                bucket_time_w3,
                plan.order.account,
                plan.order_label,
                plan.bucket_time
                ));
        plan = window_at(round - 5);
        if (plan.check_order_figures)
          check_figures(round - 5, "order", plan.order_label, order_figures_l5, plan.order_figures,
                        plan.order_credit_exact);
        if (plan.check_report_figures)
          check_figures(round - 5, "report", plan.report_label, report_figures_l5,
                        plan.report_figures, plan.report_credit_exact);
      end
      3: begin
        plan = window_at(round - 4);
        if (plan.compare_flags || plan.order.kind == EVENT_NONE)
          check(flags_l3 == plan.flags, round - 4, $sformatf(
                "flags %07b for '%s', expected %07b (reason 0x%02h)",
                flags_l3,
                plan.order_label,
                plan.flags,
                plan.reason
                ));
      end
      default: ;
    endcase
    if (phase != 1) check(!read_valid_l5, round, $sformatf("read valid in phase %0d", phase));
  endtask

  // SEQUENCE
  // Runs from reset release until the source reaches stop, then drains the loop if asked.
  task automatic run(input source_e stop, input bit drain);
    int last_window = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    phase = 0;
    round = 0;
    drive_cycle();
    while (source != stop || pending.size() > 0 || (drain && round < last_window + DRAIN_WINDOWS))
    begin
      @(negedge clk);
      sample_cycle();
      @(posedge clk);
      if (phase == PHASES - 1) begin
        phase = 0;
        round++;
      end else begin
        phase++;
      end
      if (source != stop || pending.size() > 0) last_window = round;
      drive_cycle();
    end
  endtask

  // Every model, plan and input goes back to its state after reset. The configuration is drawn
  // again from the same seed.
  task automatic restart();
    model.clear();
    void'($urandom(SEED_LIST[0]));
    configure(model);
    scenarios = new(model);
    generator = new(model, 64'd90_000_000);
    windows.delete();
    snapshots.delete();
    order_w2 = LANE_IDLE;
    order_w3 = LANE_IDLE;
    order_w4 = LANE_IDLE;
    report_w2 = LANE_IDLE;
    report_w3 = LANE_IDLE;
    report_w4 = LANE_IDLE;
    instrument_w2 = '0;
    account_w2 = '0;
    products_w4 = '0;
    order_reservation_l2 = '0;
    report_reject_l2 = '0;
    report_accept_l2 = '0;
    same_entry_l2 = 1'b0;
    release_l2 = '0;
    refill_l1 = '0;
    accept_l4 = 1'b0;
    write_row_q = '0;
    init_active = 1'b0;
    init_row = '0;
  endtask

  initial begin
    if ($value$plusargs("random_windows=%d", random_limit));
    trace = $test$plusargs("trace");
    model = new();
    restart();
    run(SOURCE_RESET, 1'b0);

    // Reset lands between clock edges with windows still in the loop.
    #(CLOCK_HALF_PERIOD / 2);
    rst_n = 1'b0;
    restart();
    scenarios.sweep();
    pending = scenarios.steps;
    source  = SOURCE_AFTER_RESET;
    run(SOURCE_DONE, 1'b1);

    foreach (model_failures[index]) $display("FAIL model: %s", model_failures[index]);
    $display("erd_exposure_tb: %0d orders, %0d applied reports, %0d state reads checked",
             orders_checked, reports_checked, reads_checked);
    foreach (reason_counts[reason])
    $display("  reason 0x%02h: %0d orders", reason, reason_counts[reason]);
    // Only the closing line may read " N failed", because make unit-test looks for " 0 failed".
    $display("erd_exposure_tb: %0d checks passed, %0d model mismatches with hand-worked values",
             passed, model_failed);
    $display("erd_exposure_tb: %0d failed", failed + model_failed);
    $finish;
  end

  // verilator lint_on UNUSEDSIGNAL

endmodule
