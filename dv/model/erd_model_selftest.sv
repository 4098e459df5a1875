module erd_model_selftest;
  import erd_pkg::*;
  import erd_model_pkg::*;

  // Test values are written as int and widened into fields, and helpers use part of their
  // arguments.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam longint unsigned OPEN_CYCLE = 1000;
  localparam bit [63:0] TOD_BASE = 64'd10_000_000;
  localparam bit [63:0] MAX_AGE = 64'd1_000_000;
  localparam bit [31:0] FAST_RATE = 32'hFFFF_FFFF;  // just under one token per ns
  localparam bit [31:0] SLOW_RATE = 32'h0040_0000;  // one token per 1024 ns
  localparam bit [127:0] BIG = 128'd1 << 90;
  localparam int S0 = 0;  // sessions
  localparam int S1 = 1;
  localparam int S2 = 2;
  localparam int S3 = 3;

  erd_ref_model model;
  longint unsigned cyc;
  int passed;
  int failed;
  int orders_sent;
  int reports_sent;
  audit_record_t last_audit;
  verdict_expect_t last_verdict;

  // CHECKING

  function automatic void check(string name, bit condition);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  function automatic bit [63:0] tod_at(longint unsigned cycle);
    return TOD_BASE + 64'(2 * cycle);
  endfunction

  function automatic longint unsigned at_phase(int phase);
    longint unsigned cycle = cyc;
    while ((cycle - OPEN_CYCLE) % 4 != longint'(phase)) cycle++;
    return cycle;
  endfunction

  // ROW IMAGES BY THE SPECIFICATION'S BIT POSITIONS

  function automatic row_image_t instrument_image(
      bit [23:0] multiplier, bit [31:0] tick, bit [40:0] tick_recip, bit [31:0] lot,
      bit [32:0] lot_recip, bit [7:0] restricted, bit [7:0] short_sell, bit bps,
      bit [31:0] collar_buy, bit [31:0] collar_sell);
    row_image_t image = '0;
    image[0] = 1'b1;
    image[24:1] = multiplier;
    image[56:25] = tick;
    image[97:57] = tick_recip;
    image[129:98] = lot;
    image[162:130] = lot_recip;
    image[170:163] = restricted;
    image[178:171] = short_sell;
    image[179] = bps;
    image[211:180] = collar_buy;
    image[243:212] = collar_sell;
    return image;
  endfunction

  function automatic row_image_t plain_instrument(bit [7:0] short_sell);
    return instrument_image(
        24'd1,
        32'd1,
        41'h100_0000_0000,
        32'd1,
        33'h1_0000_0000,
        8'h00,
        short_sell,
        1'b0,
        32'd1_000_000,
        32'd1_000_000
    );
  endfunction

  function automatic row_image_t account_image(
      bit [2:0] account_class, bit [31:0] max_quantity, bit [63:0] max_notional, bit [95:0] credit,
      bit [47:0] long_limit, bit [47:0] short_limit, bit [31:0] rate, bit [15:0] burst);
    row_image_t image = '0;
    image[0] = 1'b1;
    image[3:1] = account_class;
    image[35:4] = max_quantity;
    image[99:36] = max_notional;
    image[195:100] = credit;
    image[243:196] = long_limit;
    image[291:244] = short_limit;
    image[323:292] = rate;
    image[339:324] = burst;
    return image;
  endfunction

  function automatic row_image_t plain_account(bit [2:0] account_class, bit [95:0] credit);
    return account_image(
        account_class,
        32'd1_000_000,
        64'h7FFF_FFFF_FFFF_FFFF,
        credit,
        48'd1_000_000_000,
        48'd1_000_000_000,
        FAST_RATE,
        16'd1000
    );
  endfunction

  function automatic row_image_t ref_image(longint price, bit [63:0] stamp);
    row_image_t image = '0;
    image[0] = 1'b1;
    image[40:1] = price[39:0];
    image[104:41] = stamp;
    return image;
  endfunction

  // REGISTER ACCESS

  // Write response of the last table command. One that needs no slot answers two cycles after
  // its acceptance.
  bit command_shown;
  longint unsigned command_answer;
  bit [1:0] command_response;

  function automatic bit [1:0] write(bit [11:0] address, bit [31:0] data);
    bit [1:0] response;
    model.axil_write(cyc, address, data, response);
    if (address == REG_TABLE_COMMAND) begin
      command_shown = !model.state_access_pending();
      command_answer = cyc + 2;
      command_response = response;
    end
    cyc++;
    return response;
  endfunction

  function automatic bit access_done(longint unsigned answered, bit [1:0] response,
                                     output string complaint);
    command_shown = 1'b1;
    command_answer = answered;
    command_response = response;
    return model.state_access_done(answered, response, complaint);
  endfunction

  // The scenarios below refuse a command with idle windows to test its undo. The refusal itself
  // is judged wrong once those windows have ended.
  function automatic bit refuse_now(longint unsigned answered, output string complaint);
    string judgement;
    bit settled = access_done(answered, RESP_SLVERR, complaint);
    check("a refusal with an idle window is judged wrong", !model.state_access_check(
          answered + 4, judgement) && judgement != "");
    return settled;
  endfunction

  // Exact when every bit is fixed.
  function automatic bit [31:0] read_masked(bit [11:0] address, output bit [31:0] care);
    read_expect_t expected;
    bit [31:0] data;
    bit [1:0] response;
    model.axil_read(cyc, address, expected, response);
    model.read_result(expected, cyc, command_shown, command_answer, command_response, data, care);
    cyc++;
    return data;
  endfunction

  function automatic bit [31:0] read(bit [11:0] address, output bit exact);
    bit [31:0] care;
    bit [31:0] data = read_masked(address, care);
    exact = care == '1;
    return data;
  endfunction

  // A state-table command here meets no report, so it settles OKAY after the first window.
  function automatic void settle_access(bit [1:0] response);
    string complaint;
    if (!model.state_access_pending()) return;
    cyc += 8;
    check("state-table command settles", access_done(cyc, response, complaint));
    cyc += 4;
    check($sformatf("state-table command found an idle window (%s)", complaint),
          model.state_access_check(cyc, complaint));
  endfunction

  function automatic bit [1:0] table_command(int table_id, int row, int way, int command,
                                             row_image_t image);
    bit [1:0] response;
    for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
      void'(write(REG_TABLE_DATA + 12'(4 * word), image[32*word+:32]));
    end
    void'(write(REG_TABLE_SELECT, table_id));
    void'(write(REG_TABLE_ROW, {6'b0, 2'(way), 24'(row)}));
    response = write(REG_TABLE_COMMAND, command);
    settle_access(response);
    return response;
  endfunction

  // Exactness is taken over the first `words` words only.
  function automatic row_image_t table_read(int table_id, int row, int way, output bit exact,
                                            input int words = TABLE_DATA_WORDS);
    row_image_t image;
    bit word_exact;
    void'(write(REG_TABLE_SELECT, table_id));
    void'(write(REG_TABLE_ROW, {6'b0, 2'(way), 24'(row)}));
    check("table read accepted", write(REG_TABLE_COMMAND, COMMAND_READ) == RESP_OKAY);
    settle_access(RESP_OKAY);
    cyc += 2;
    exact = 1'b1;
    for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
      image[32*word+:32] = read(REG_TABLE_DATA + 12'(4 * word), word_exact);
      if (word < words) exact &= word_exact;
    end
    return image;
  endfunction

  function automatic void direct_write(string name, int table_id, int row, row_image_t image);
    check(name, table_command(table_id, row, 0, COMMAND_WRITE, image) == RESP_OKAY);
  endfunction

  function automatic void session_config(int session, bit enabled, bit [31:0] rate,
                                         bit [15:0] burst);
    void'(write(REG_SESSION_CONFIG + 12'(16 * session), {31'b0, enabled}));
    void'(write(REG_SESSION_CONFIG + 12'(16 * session + 4), rate));
    void'(write(REG_SESSION_CONFIG + 12'(16 * session + 8), {16'b0, burst}));
  endfunction

  // STREAMS

  function automatic bit [255:0] order_head(int order_type, int side, int session, int account,
                                            int instrument, bit [63:0] client_order_id);
    bit [255:0] beat = '0;
    beat[7:0] = KIND_ORDER;
    beat[15:8] = 8'(order_type);
    beat[23:16] = 8'(side);
    beat[31:24] = 8'(session);
    beat[47:32] = 16'(account);
    beat[63:48] = 16'(instrument);
    beat[127:64] = client_order_id;
    beat[255:128] = {64'hC11E_47DA_7A00_0000, client_order_id};
    return beat;
  endfunction

  function automatic bit [255:0] order_tail(longint price, int unsigned quantity);
    bit [255:0] beat = '0;
    beat[39:0]  = price[39:0];
    beat[95:64] = quantity;
    return beat;
  endfunction

  function automatic void send_raw(longint unsigned t0, bit [255:0] head, bit tlast0,
                                   bit have_beat1, bit [255:0] tail, bit tlast1, bit [63:0] tod);
    if (t0 + 1 < cyc) $fatal(1, "selftest: order at %0d placed after cycle %0d", t0, cyc);
    model.order(t0, head, tlast0, have_beat1, tail, tlast1, tod);
    orders_sent++;
    cyc = t0 + 2;
  endfunction

  function automatic void send(longint unsigned t0, int order_type, int side, int session,
                               int account, int instrument, bit [63:0] client_order_id,
                               longint price, int unsigned quantity, bit [63:0] tod);
    send_raw(t0, order_head(order_type, side, session, account, instrument, client_order_id), 1'b0,
             1'b1, order_tail(price, quantity), 1'b1, tod);
  endfunction

  // Pops the verdict and the audit record of the oldest order and checks its outcome.
  function automatic void expect_order(string name, longint unsigned t0, bit accept,
                                       bit [7:0] reason);
    if (model.verdict_q.size() == 0 || model.audit_q.size() == 0) begin
      check({name, ": verdict present"}, 1'b0);
      return;
    end
    last_verdict = model.verdict_q.pop_front();
    last_audit   = model.audit_q.pop_front();
    void'(model.audit_exact_q.pop_front());
    check($sformatf(
          "%s: accept %0d reason 0x%02h (got %0d 0x%02h)",
          name,
          accept,
          reason,
          last_verdict.accept,
          last_verdict.reason
          ), last_verdict.accept == accept && last_verdict.reason == reason);
    check({name, ": verdict cycle"}, last_verdict.cycle == t0 + 32);
    check({name, ": audit of the verdict"},
          last_audit.kind == AUDIT_VERDICT && last_audit.reason == reason &&
          last_audit.sequence_number == last_verdict.sequence_number);
  endfunction

  function automatic void order_step(string name, longint unsigned t0, int order_type, int side,
                                     int session, int account, int instrument,
                                     bit [63:0] client_order_id, longint price,
                                     int unsigned quantity, bit accept, bit [7:0] reason);
    send(t0, order_type, side, session, account, instrument, client_order_id, price, quantity,
         tod_at(t0));
    expect_order(name, t0, accept, reason);
  endfunction

  function automatic void new_order(string name, int side, int session, int account, int instrument,
                                    bit [63:0] client_order_id, longint price,
                                    int unsigned quantity, bit accept, bit [7:0] reason);
    order_step(name, at_phase(0), ORDER_NEW, side, session, account, instrument, client_order_id,
               price, quantity, accept, reason);
  endfunction

  function automatic void expect_figures(string name, longint position_before,
                                         longint position_after, bit [95:0] credit_before,
                                         bit [95:0] credit_after);
    check($sformatf(
          "%s: figures %0d %0d %0d %0d (got %0d %0d %0d %0d)",
          name,
          position_before,
          position_after,
          credit_before,
          credit_after,
          $signed(
              last_audit.position_before
          ),
          $signed(
              last_audit.position_after
          ),
          last_audit.credit_before,
          last_audit.credit_after
          ),
          last_audit.position_before == position_before[47:0] &&
          last_audit.position_after == position_after[47:0] &&
          last_audit.credit_before == credit_before && last_audit.credit_after == credit_after);
  endfunction

  function automatic void send_report(string name, int report_type, int request, int session,
                                      int account, int instrument, bit [63:0] client_order_id,
                                      longint price, int unsigned quantity, bit [7:0] reason);
    bit [255:0] beat = '0;
    longint unsigned cycle = cyc;
    beat[7:0] = KIND_REPORT;
    beat[15:8] = 8'(report_type);
    beat[23:16] = 8'(request);
    beat[31:24] = 8'(session);
    beat[47:32] = 16'(account);
    beat[63:48] = 16'(instrument);
    beat[127:64] = client_order_id;
    beat[167:128] = price[39:0];
    beat[207:176] = quantity;
    model.report(cycle, beat, 1'b1, tod_at(cycle));
    reports_sent++;
    cyc++;
    last_audit = model.audit_q.pop_front();
    void'(model.audit_exact_q.pop_front());
    check($sformatf("%s: report reason 0x%02h (got 0x%02h)", name, reason, last_audit.reason),
          last_audit.kind == AUDIT_REPORT && last_audit.reason == reason &&
          last_audit.sequence_number == reports_sent - 1);
  endfunction

  function automatic void feed(longint unsigned cycle, int instrument, longint price,
                               bit [63:0] stamp);
    bit [127:0] beat = '0;
    beat[7:0]   = KIND_REF_PRICE;
    beat[31:16] = 16'(instrument);
    beat[71:32] = price[39:0];
    model.ref_price(cycle, beat, stamp);
    cyc = cycle + 1;
  endfunction

  function automatic bit [255:0] cancel_beat(int side, int session, int account, int instrument,
                                             bit [63:0] client_order_id);
    bit [255:0] beat = order_head(
        ORDER_CANCEL, side, session, account, instrument, client_order_id
    );
    beat[255:128] = '0;
    return beat;
  endfunction

  // SCENARIOS

  function automatic void layout_checks();
    row_image_t   image = '0;
    order_entry_t entry;
    check("instrument row is 244 bits", $bits(instrument_row_t) == 244);
    check("account row is 340 bits", $bits(account_row_t) == 340);
    check("reference row is 105 bits", $bits(ref_row_t) == 105);
    check("open-order entry is 467 bits", $bits(order_entry_t) == 467);
    check("position entry is 177 bits", $bits(position_entry_t) == 177);
    check("account state row is 304 bits", $bits(account_state_t) == 304);
    image[0] = 1'b1;
    image[5:1] = 5'd7;
    image[69:6] = 64'h1234;
    image[85:70] = 16'd9;
    image[101:86] = 16'd33;
    image[102] = 1'b1;
    image[106] = 1'b1;
    image[146:107] = 40'd10;
    image[178:147] = 32'd60;
    image[338:243] = 96'd600;
    image[370:339] = 32'd40;
    image[466:371] = 96'd400;
    entry = image[466:0];
    check("open-order entry fields sit where the specification puts them",
          entry.session == 7 && entry.client_order_id == 64'h1234 && entry.account == 9 &&
          entry.instrument == 33 && entry.side && entry.cancel_requested &&
          !entry.cancel_pending && entry.live.price == 10 && entry.live.leaves == 60 &&
          entry.live.open_notional == 600 && entry.requested.leaves == 40 &&
          entry.requested.open_notional == 400);
    // session 2 is key bit 65, so index bit 1; client order id bit 16 folds into index bit 0
    check("open-order set of session 2, id 2^16 is 3", open_set_of(2, 64'h1_0000) == 3);
    check("package open-order hash agrees", open_set_hash(2, 64'h1_0000) == 3);
    // nibble fold 0 ^ 8 ^ 0 ^ 1
    check("position set of account 16, instrument 128 is 9", position_set_of(16, 128) == 9);
    check("package position hash agrees", position_set_hash(16, 128) == 9);
  endfunction

  function automatic void before_init();
    bit exact;
    cyc = 10;
    check("table command before init is refused", write(REG_TABLE_COMMAND, COMMAND_READ
          ) == RESP_SLVERR);
    check("COMMIT before init is refused", write(REG_COMMIT, 1) == RESP_SLVERR);
    void'(read(REG_STATUS, exact));
    check("STATUS before the streams open is not exact", !exact);
    check("ID reads 0x45524450", read(REG_ID, exact) == 32'h4552_4450 && exact);
    model.streams_open(OPEN_CYCLE);
    cyc = OPEN_CYCLE + 1;
  endfunction

  function automatic void configure();
    bit exact;
    int plain_instruments[] = '{0, 5, 6, 7, 8, 9, 24, 33, 34, 36, 128, 144};
    int plain_accounts[] = '{0, 6, 7, 8, 9, 16};
    int priced_instruments[] = '{0, 5, 8, 9, 24, 32, 33, 36, 128, 144};
    direct_write(
        "instrument 1", TABLE_INSTRUMENT, 1, instrument_image(
        24'd10, 32'd5, 41'd219902325556, 32'd10, 33'd429496730, 8'h00, 8'h00, 1'b0, 32'd100, 32'd100
        ));
    direct_write("instrument 2", TABLE_INSTRUMENT, 2, instrument_image(
                 24'd1,
                 32'd1,
                 41'h100_0000_0000,
                 32'd1,
                 33'h1_0000_0000,
                 8'h08,
                 8'h00,
                 1'b1,
                 32'd100,
                 32'd100
                 ));
    foreach (plain_instruments[i]) begin
      int instrument = plain_instruments[i];
      direct_write($sformatf("instrument %0d", instrument), TABLE_INSTRUMENT, instrument,
                   plain_instrument(8'h00));
    end
    direct_write("instrument 32", TABLE_INSTRUMENT, 32, plain_instrument(8'h04));

    direct_write(
        "account 1", TABLE_ACCOUNT, 1, account_image(
        3'd0, 32'd1000, 64'd100_000_000, 96'd200_000_000, 48'd500, 48'd300, FAST_RATE, 16'd1000));
    direct_write("account 2", TABLE_ACCOUNT, 2, plain_account(3'd2, BIG[95:0]));
    direct_write("account 3", TABLE_ACCOUNT, 3, plain_account(3'd3, BIG[95:0]));
    direct_write("account 4", TABLE_ACCOUNT, 4, plain_account(3'd0, 96'd1000));
    direct_write("account 5", TABLE_ACCOUNT, 5, plain_account(3'd0, {96{1'b1}}));
    foreach (plain_accounts[i]) begin
      int account = plain_accounts[i];
      direct_write($sformatf("account %0d", account), TABLE_ACCOUNT, account, plain_account(
                   3'd0, BIG[95:0]));
    end

    direct_write("reference 2", TABLE_REF_PRICE, 2, ref_image(10000, tod_at(cyc)));
    foreach (priced_instruments[i]) begin
      int instrument = priced_instruments[i];
      direct_write($sformatf("reference %0d", instrument), TABLE_REF_PRICE, instrument, ref_image(
                   100, tod_at(cyc)));
    end

    session_config(S0, 1'b1, FAST_RATE, 16'd1000);
    session_config(S1, 1'b1, FAST_RATE, 16'd1000);
    session_config(S2, 1'b1, FAST_RATE, 16'd1000);
    session_config(S3, 1'b1, SLOW_RATE, 16'd2);
    void'(write(REG_REF_MAX_AGE_LO, MAX_AGE[31:0]));
    void'(write(REG_REF_MAX_AGE_HI, MAX_AGE[63:32]));
    check("session shadow reads back", read(REG_SESSION_CONFIG + 12'h038, exact) == 32'd2 && exact);
    check("first COMMIT accepted", write(REG_COMMIT, 1) == RESP_OKAY);
    cyc += 20;
    check("EPOCH is 1 after the first commit", read(REG_EPOCH, exact) == 1 && exact);
    feed(cyc, 1, 10000, tod_at(cyc));
  endfunction

  function automatic void disabled_orders();
    longint unsigned t0 = at_phase(0);
    send_raw(t0, order_head(ORDER_NEW, 0, S0, 1, 1, 64'hD0), 1'b0, 1'b0, '0, 1'b0, tod_at(t0));
    expect_order("truncated while disabled", t0, 1'b0, REASON_FRAMING);
    check("truncated order egress keeps beat 0 and zeroes beat 1",
          model.egress_q.size() == 1 && model.egress_q[0].beat0 == order_head(
          ORDER_NEW, 0, S0, 1, 1, 64'hD0
          ) && model.egress_q[0].beat1 == '0 && model.egress_q[0].tuser == 33'd0);
    void'(model.egress_q.pop_front());
    new_order("good order while disabled", 0, S0, 1, 1, 64'hD1, 10000, 50, 1'b0,
              REASON_GATE_DISABLED);
    check("second order has sequence 1", last_verdict.sequence_number == 1);
    new_order("session 40 while disabled", 0, 40, 1, 1, 64'hD2, 10000, 50, 1'b0,
              REASON_GATE_DISABLED);
    check("disabled reject has zero figures",
          last_audit.position_before == 0 && last_audit.credit_before == 0);
    check("CONTROL enable accepted", write(REG_CONTROL, 1) == RESP_OKAY);
  endfunction

  function automatic void first_accept();
    longint unsigned t0 = at_phase(0);
    longint net;
    longint unsigned buy, sell;
    // U = 10000 x 10, N = 50 x U
    order_step("first new order", t0, ORDER_NEW, 0, S0, 1, 1, 64'h2, 10000, 50, 1'b1, REASON_NONE);
    expect_figures("first new order", 0, 50, 0, 96'd5_000_000);
    check("first accept audit fields",
          last_audit.event_type == 0 && last_audit.session == 0 && last_audit.account == 1 &&
          last_audit.instrument == 1 && last_audit.client_order_id == 64'h2 &&
          last_audit.epoch == 1 && last_audit.timestamp == tod_at(
          t0) && !last_audit.gap);
    check("first accept verdict fields",
          last_verdict.session == 0 && last_verdict.client_order_id == 64'h2 &&
          last_verdict.sequence_number == 32'(orders_sent - 1));
    check("position 1/1 after the first order", model.get_position(1, 1, net, buy, sell
          ) && net == 0 && buy == 50 && sell == 0);
  endfunction

  function automatic void static_rejects();
    new_order("quantity 0", 0, S0, 1, 1, 64'h10, 10000, 0, 1'b0, REASON_BAD_QUANTITY);
    new_order("quantity 1010", 0, S0, 1, 1, 64'h11, 10000, 1010, 1'b0, REASON_MAX_QUANTITY);
    // N = 1000 x 10005 x 10 = 100,050,000
    new_order("notional past 1e8", 0, S0, 1, 1, 64'h12, 10005, 1000, 1'b0, REASON_MAX_NOTIONAL);
    new_order("price 10003 off tick 5", 0, S0, 1, 1, 64'h13, 10003, 50, 1'b0, REASON_TICK);
    new_order("quantity 55 off lot 10", 0, S0, 1, 1, 64'h14, 10000, 55, 1'b0, REASON_LOT);
    new_order("quantity and tick both fail", 0, S0, 1, 1, 64'h15, 10003, 1010, 1'b0,
              REASON_MAX_QUANTITY);
    new_order("class 3 on instrument 2", 0, S0, 3, 2, 64'h16, 10000, 10, 1'b0, REASON_RESTRICTED);
    new_order("no reference for instrument 7", 0, S0, 1, 7, 64'h17, 100, 10, 1'b0,
              REASON_REF_MISSING);
    new_order("session 5 not enabled", 0, 5, 1, 1, 64'h18, 10000, 10, 1'b0, REASON_UNKNOWN_SESSION);
    new_order("session 40", 0, 40, 1, 1, 64'h19, 10000, 10, 1'b0, REASON_UNKNOWN_SESSION);
    new_order("account 10 not valid", 0, S0, 10, 1, 64'h1A, 10000, 10, 1'b0,
              REASON_UNKNOWN_ACCOUNT);
    new_order("account 70 out of range", 0, S0, 70, 1, 64'h1B, 10000, 10, 1'b0,
              REASON_UNKNOWN_ACCOUNT);
    new_order("instrument 10 not valid", 0, S0, 1, 10, 64'h1C, 10000, 10, 1'b0,
              REASON_UNKNOWN_INSTRUMENT);
    new_order("instrument 300 out of range", 0, S0, 1, 300, 64'h1D, 10000, 10, 1'b0,
              REASON_UNKNOWN_INSTRUMENT);
    order_step("type 3", at_phase(0), 3, 0, S0, 1, 1, 64'h1E, 10000, 10, 1'b0, REASON_BAD_FIELD);
    new_order("side 2", 2, S0, 1, 1, 64'h1F, 10000, 10, 1'b0, REASON_BAD_FIELD);
    check("bad field has zero figures", last_audit.position_before == 0);
    begin
      longint unsigned t0 = at_phase(0);
      send_raw(t0, order_head(ORDER_NEW, 0, S0, 1, 1, 64'h20), 1'b1, 1'b0, '0, 1'b0, tod_at(t0));
      expect_order("one-beat record", t0, 1'b0, REASON_FRAMING);
      t0 = at_phase(0);
      send_raw(t0, order_head(ORDER_NEW, 0, S0, 1, 1, 64'h20), 1'b0, 1'b1, order_tail(10000, 10),
               1'b0, tod_at(t0));
      expect_order("second beat without tlast", t0, 1'b0, REASON_FRAMING);
      t0 = at_phase(0);
      send_raw(t0, order_head(ORDER_NEW, 0, S0, 1, 1, 64'h20) ^ 256'h1, 1'b0, 1'b1, order_tail(
               10000, 10), 1'b1, tod_at(t0));
      expect_order("kind 0x4E", t0, 1'b0, REASON_FRAMING);
    end

    // Collar in increments: ref 10000, bounds 100
    new_order("buy at ref + 100", 0, S0, 2, 1, 64'h30, 10100, 10, 1'b1, REASON_NONE);
    new_order("buy at ref + 105", 0, S0, 2, 1, 64'h31, 10105, 10, 1'b0, REASON_COLLAR);
    new_order("sell at ref - 100", 1, S0, 2, 1, 64'h32, 9900, 10, 1'b1, REASON_NONE);
    new_order("sell at ref - 105", 1, S0, 2, 1, 64'h33, 9895, 10, 1'b0, REASON_COLLAR);
    // Collar in basis points: floor(10000 x 100 x 6871948 / 2^36) = 100
    new_order("bps buy at ref + 100", 0, S0, 2, 2, 64'h34, 10100, 10, 1'b1, REASON_NONE);
    new_order("bps buy at ref + 101", 0, S0, 2, 2, 64'h35, 10101, 10, 1'b0, REASON_COLLAR);
    new_order("bps sell at ref - 100", 1, S0, 2, 2, 64'h36, 9900, 10, 1'b1, REASON_NONE);
    new_order("bps sell at ref - 101", 1, S0, 2, 2, 64'h37, 9899, 10, 1'b0, REASON_COLLAR);

    // Reference age: exactly the maximum passes, 8 ns more does not
    begin
      longint unsigned t0 = at_phase(0) + 4;
      feed(t0 - 3, 6, 100, tod_at(t0) - MAX_AGE);
      order_step("reference age at the maximum", t0, ORDER_NEW, 0, S1, 2, 6, 64'h38, 100, 1, 1'b1,
                 REASON_NONE);
      order_step("reference age past the maximum", t0 + 4, ORDER_NEW, 0, S1, 2, 6, 64'h39, 100, 1,
                 1'b0, REASON_REF_STALE);
    end

    // An update arriving with the order is not seen
    begin
      longint unsigned t0 = at_phase(0) + 4;
      feed(t0 - 1, 7, 100, tod_at(t0));
      order_step("reference from the cycle before", t0 + 1, ORDER_NEW, 0, S1, 2, 7, 64'h3A, 100, 1,
                 1'b1, REASON_NONE);
    end
    begin
      longint unsigned t0 = at_phase(0);
      feed(t0, 36, 100, 64'd1);
      order_step("reference from the same cycle is not seen", t0, ORDER_NEW, 0, S1, 2, 36, 64'h3B,
                 100, 1, 1'b1, REASON_NONE);
      order_step("reference from an earlier cycle is seen", t0 + 4, ORDER_NEW, 0, S1, 2, 36, 64'h3C,
                 100, 1, 1'b0, REASON_REF_STALE);
    end
  endfunction

  function automatic void open_order_rules();
    bit [63:0] set_ids[] = '{64'hC, 64'hC0, 64'hC00, 64'hC000};
    new_order("duplicate of 0x2", 0, S0, 1, 1, 64'h2, 10000, 10, 1'b0, REASON_DUPLICATE);
    order_step("cancel of unknown id", at_phase(0), ORDER_CANCEL, 0, S0, 1, 1, 64'h99, 0, 0, 1'b0,
               REASON_UNKNOWN_ORDER);
    order_step("cancel naming the wrong instrument", at_phase(0), ORDER_CANCEL, 0, S0, 1, 2, 64'h2,
               0, 0, 1'b0, REASON_UNKNOWN_ORDER);

    // Session 2 is key bit 65 and 0xC folds to 0b1100, so all five ids fall in set 14
    foreach (set_ids[i]) begin
      new_order($sformatf("set 14 way %0d", i), 0, S2, 0, 0, set_ids[i], 100, 10, 1'b1,
                REASON_NONE);
    end
    new_order("set 14 full", 0, S2, 0, 0, 64'hC_0000, 100, 10, 1'b0, REASON_ORDER_SET_FULL);
    cyc += 60;
    foreach (set_ids[way]) begin
      bit exact;
      // Requested terms start in word 10 and are open with no replace pending.
      row_image_t image = table_read(TABLE_OPEN_ORDER, 14, way, exact, 10);
      check($sformatf("set 14 way %0d holds its id", way),
            exact && image[0] &&
            image[5:1] == S2 && image[69:6] == set_ids[way] &&
            image[178:147] == 10 && image[338:243] == 1000);
    end

    // The nibbles of {account, instrument} XOR to 9 for all five pairs, so they share set 9
    new_order("position 0/9", 0, S0, 0, 9, 64'h21, 100, 1, 1'b1, REASON_NONE);
    new_order("position 0/144", 0, S0, 0, 144, 64'h22, 100, 1, 1'b1, REASON_NONE);
    new_order("position 0/24", 0, S0, 0, 24, 64'h23, 100, 1, 1'b1, REASON_NONE);
    new_order("position 16/8", 0, S0, 16, 8, 64'h24, 100, 1, 1'b1, REASON_NONE);
    new_order("position set 9 full", 0, S0, 16, 128, 64'h25, 100, 1, 1'b0,
              REASON_POSITION_SET_FULL);
    check("set-full reject has figures of no position",
          last_audit.position_before == 0 && last_audit.credit_before == 96'd100);
    cyc += 60;
    begin
      bit exact;
      row_image_t image = table_read(TABLE_POSITION, 9, 3, exact);
      check("position set 9 way 3 is 16/8 with open buy 1",
            exact && image[0] && image[16:1] == 16 && image[32:17] == 8 && image[80:33] == 0 &&
            image[128:81] == 1 && image[176:129] == 0);
    end
  endfunction

  function automatic void exposure_limits();
    bit exact;
    // Account 1: long 500, short 300, holds buy 50 of instrument 1 at U = 100000
    new_order("buy to the long limit", 0, S0, 1, 1, 64'h3, 10000, 450, 1'b1, REASON_NONE);
    expect_figures("buy to the long limit", 50, 500, 96'd5_000_000, 96'd50_000_000);
    new_order("buy past the long limit", 0, S0, 1, 1, 64'h4, 10000, 10, 1'b0, REASON_LONG_LIMIT);
    expect_figures("buy past the long limit", 500, 500, 96'd50_000_000, 96'd50_000_000);
    new_order("sell to the short limit", 1, S0, 1, 1, 64'h5, 10000, 300, 1'b1, REASON_NONE);
    expect_figures("sell to the short limit", 0, 300, 96'd50_000_000, 96'd80_000_000);
    new_order("sell past the short limit", 1, S0, 1, 1, 64'h6, 10000, 10, 1'b0, REASON_SHORT_LIMIT);

    // A fill of 20 moves net to 20 and 2,000,000 into executed notional
    send_report("partial fill of 0x2", REPORT_PARTIAL_FILL, ORDER_NEW, S0, 1, 1, 64'h2, 10000, 20,
                REASON_NONE);
    expect_figures("partial fill of 0x2", 500, 500, 96'd80_000_000, 96'd80_000_000);
    begin
      longint net;
      longint unsigned buy, sell;
      bit [95:0] open, executed;
      order_entry_t entry;
      check("position 1/1 after the fill", model.get_position(1, 1, net, buy, sell
            ) && net == 20 && buy == 480 && sell == 300);
      model.get_account(1, open, executed);
      check("account 1 after the fill", open == 96'd78_000_000 && executed == 96'd2_000_000);
      check("entry 0x2 after the fill", model.get_order(8'(S0), 64'h2, entry
            ) && entry.live.leaves == 30 && entry.live.open_notional == 96'd3_000_000);
    end
    new_order("buy still at the long limit", 0, S0, 1, 1, 64'h4, 10000, 10, 1'b0,
              REASON_LONG_LIMIT);
    new_order("sell to the short limit again", 1, S0, 1, 1, 64'h7, 10000, 20, 1'b1, REASON_NONE);
    expect_figures("sell to the short limit again", 280, 300, 96'd80_000_000, 96'd82_000_000);
    new_order("sell past the short limit again", 1, S0, 1, 1, 64'h6, 10000, 10, 1'b0,
              REASON_SHORT_LIMIT);

    // Short-sell restriction: class 2 on instrument 32
    new_order("restricted short sale", 1, S1, 2, 32, 64'h50, 100, 1, 1'b0,
              REASON_SHORT_SELL_RESTRICTED);
    new_order("buy 5 of instrument 32", 0, S1, 2, 32, 64'h51, 100, 5, 1'b1, REASON_NONE);
    send_report("fill of 0x51", REPORT_FULL_FILL, ORDER_NEW, S1, 2, 32, 64'h51, 100, 5,
                REASON_NONE);
    expect_figures("fill of 0x51", 5, 5, 96'd2_200_800, 96'd2_200_800);
    new_order("sell down to flat", 1, S1, 2, 32, 64'h52, 100, 5, 1'b1, REASON_NONE);
    new_order("sell one past flat", 1, S1, 2, 32, 64'h53, 100, 1, 1'b0,
              REASON_SHORT_SELL_RESTRICTED);

    // Credit: account 4 has a limit of 1000
    new_order("credit to the limit", 0, S1, 4, 33, 64'h54, 100, 10, 1'b1, REASON_NONE);
    new_order("credit one past", 0, S1, 4, 33, 64'h55, 1, 1, 1'b0, REASON_CREDIT_LIMIT);
    expect_figures("credit one past", 10, 10, 96'd1000, 96'd1000);

    check("two LONG_LIMIT verdicts counted", model.reason_count(REASON_LONG_LIMIT) == 2);
    cyc += 60;
    check("REASON_COUNT of SHORT_LIMIT reads 2", read(
          REG_REASON_COUNT + 12'(4 * REASON_SHORT_LIMIT), exact) == 2 && exact);
  endfunction

  function automatic void cancel_rules();
    order_step("cancel of 0x5", at_phase(0), ORDER_CANCEL, 1, S0, 1, 1, 64'h5, 0, 0, 1'b1,
               REASON_NONE);
    expect_figures("cancel of 0x5", 300, 300, 96'd82_000_000, 96'd82_000_000);
    order_step("second cancel of 0x5", at_phase(0), ORDER_CANCEL, 1, S0, 1, 1, 64'h5, 0, 0, 1'b0,
               REASON_CANCEL_PENDING);
    order_step("replace of 0x5", at_phase(0), ORDER_REPLACE, 1, S0, 1, 1, 64'h5, 10000, 100, 1'b0,
               REASON_CANCEL_PENDING);
    send_report("cancel ack of 0x5", REPORT_CANCEL_ACK, ORDER_CANCEL, S0, 1, 1, 64'h5, 0, 0,
                REASON_NONE);
    expect_figures("cancel ack of 0x5", 300, 0, 96'd82_000_000, 96'd52_000_000);
    send_report("ack of unknown 0x5", REPORT_ACK, ORDER_NEW, S0, 1, 1, 64'h5, 0, 0,
                REASON_UNKNOWN_ORDER);
    check("unknown report has zero figures", last_audit.credit_before == 0);
    begin
      bit [255:0] beat = '0;
      model.report(cyc, beat, 1'b0, tod_at(cyc));
      reports_sent++;
      cyc++;
      last_audit = model.audit_q.pop_front();
      void'(model.audit_exact_q.pop_front());
      check("report without tlast is FRAMING", last_audit.reason == REASON_FRAMING);
    end
    check("one unknown and one malformed report",
          model.unknown_reports() == 1 && model.malformed_reports() == 1);
  endfunction

  function automatic void replace_sequence();
    longint net;
    longint unsigned buy, sell;
    bit [95:0] open, executed;
    order_entry_t entry;
    // U = 10, N = 1000; the replace down keeps Q = 100 and R = 1000 until it is answered
    new_order("new 100 at 10", 0, S1, 6, 33, 64'h60, 10, 100, 1'b1, REASON_NONE);
    order_step("replace down to 60", at_phase(0), ORDER_REPLACE, 0, S1, 6, 33, 64'h60, 10, 60, 1'b1,
               REASON_NONE);
    expect_figures("replace down to 60", 100, 100, 96'd1000, 96'd1000);
    order_step("second replace", at_phase(0), ORDER_REPLACE, 0, S1, 6, 33, 64'h60, 10, 50, 1'b0,
               REASON_REPLACE_PENDING);
    send_report("fill of the original 100", REPORT_FULL_FILL, ORDER_NEW, S1, 6, 33, 64'h60, 10, 100,
                REASON_NONE);
    expect_figures("fill of the original 100", 100, 160, 96'd1000, 96'd1600);
    check("entry stays with Q 60 and R 600", model.get_order(8'(S1), 64'h60, entry
          ) && entry.live.leaves == 0 && entry.replace_pending && model.get_position(
          6, 33, net, buy, sell) && net == 100 && buy == 60);
    send_report("reject of the replace", REPORT_REJECT, ORDER_REPLACE, S1, 6, 33, 64'h60, 10, 0,
                REASON_NONE);
    expect_figures("reject of the replace", 160, 100, 96'd1600, 96'd1000);
    model.get_account(6, open, executed);
    check("entry 0x60 closed and released", !model.get_order(8'(S1), 64'h60, entry
          ) && model.get_position(6, 33, net, buy, sell
          ) && net == 100 && buy == 0 && sell == 0 && open == 0 && executed == 96'd1000);
    check("no overfill so far", model.overfills() == 0);
  endfunction

  // Session 3 refills one token per 1024 ns up to 2 tokens
  function automatic void token_buckets();
    bit [63:0] start = 64'd10_100_000;
    bit [63:0] wrap_stamp = 64'hFFFF_FFFF_FFFF_FC18;  // 2^64 - 1000
    longint unsigned t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S3, 7, 33, 64'h70, 100, 1, start);
    expect_order("full bucket", t0, 1'b1, REASON_NONE);
    send(t0 + 4, ORDER_NEW, 0, S3, 7, 33, 64'h71, 100, 1, start);
    expect_order("last token at the same tod", t0 + 4, 1'b1, REASON_NONE);
    send(t0 + 8, ORDER_NEW, 0, S3, 7, 33, 64'h72, 100, 1, start + 1023);
    expect_order("1023 ns is short of a token", t0 + 8, 1'b0, REASON_SESSION_RATE);
    send(t0 + 12, ORDER_NEW, 0, S3, 7, 33, 64'h73, 100, 1, start + 1024);
    expect_order("1024 ns makes a token", t0 + 12, 1'b1, REASON_NONE);
    feed(t0 + 13, 34, 100, wrap_stamp);
    send(t0 + 16, ORDER_NEW, 0, S3, 7, 34, 64'h74, 100, 1, 64'hFFFF_FFFF_FFFF_FE00);
    expect_order("jump to 2^64 - 512 refills nothing", t0 + 16, 1'b0, REASON_SESSION_RATE);
    send(t0 + 20, ORDER_NEW, 0, S3, 7, 34, 64'h75, 100, 1, 64'd512);
    expect_order("1024 ns across the wrap", t0 + 20, 1'b1, REASON_NONE);
    send(t0 + 24, ORDER_CANCEL, 0, S3, 7, 34, 64'h75, 0, 0, 64'd512);
    expect_order("cancel takes no token", t0 + 24, 1'b1, REASON_NONE);
  endfunction

  // Session 3 again on its own instrument, with account 7, whose bucket refills just under one
  // token per ns up to 1000
  function automatic void disabled_buckets();
    bit [63:0] start = 64'd20_000_000;
    row_image_t earlier;
    row_image_t written;
    string complaint;
    bit exact;
    longint unsigned t0;
    bit [63:0] accepted[] = '{64'h80, 64'h81, 64'h84, 64'h86, 64'h89};

    // empty session bucket
    feed(at_phase(1), 144, 100, start);
    t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S3, 7, 144, 64'h80, 100, 1, start);
    expect_order("first of two tokens", t0, 1'b1, REASON_NONE);
    send(t0 + 4, ORDER_NEW, 0, S3, 7, 144, 64'h81, 100, 1, start);
    expect_order("second of two tokens", t0 + 4, 1'b1, REASON_NONE);
    cyc += 100;
    earlier = table_read(TABLE_ACCOUNT_STATE, 7, 0, exact, 10);
    check("account bucket time is the last order's tod", earlier[303:240] == start && exact);

    // GATE_DISABLED leaves both buckets
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S3, 7, 144, 64'h82, 100, 1, start + 4096);
    expect_order("new order while disabled", t0, 1'b0, REASON_GATE_DISABLED);
    send(t0 + 4, ORDER_CANCEL, 0, S3, 7, 144, 64'h80, 0, 0, start + 4096);
    expect_order("cancel while disabled", t0 + 4, 1'b0, REASON_GATE_DISABLED);
    cyc += 100;
    check("disabled orders leave the account bucket", table_read(
          TABLE_ACCOUNT_STATE, 7, 0, exact, 10) == earlier && exact);
    void'(write(REG_CONTROL, 1));
    cyc += 4;

    // The tod steps back below the disabled orders, so only the refill from the last enabled order
    // counts.
    t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S3, 7, 144, 64'h83, 100, 1, start + 1023);
    expect_order("disabled orders refilled nothing", t0, 1'b0, REASON_SESSION_RATE);
    send(t0 + 4, ORDER_NEW, 0, S3, 7, 144, 64'h84, 100, 1, start + 1024);
    expect_order("refill from before the disabled orders", t0 + 4, 1'b1, REASON_NONE);

    // Any other reject still refills and writes its buckets.
    send(t0 + 8, ORDER_NEW, 0, S3, 7, 144, 64'h85, 100, 0, start + 4096);
    expect_order("zero quantity", t0 + 8, 1'b0, REASON_BAD_QUANTITY);
    send(t0 + 12, ORDER_NEW, 0, S3, 7, 144, 64'h86, 100, 1, start + 2000);
    expect_order("zero quantity refilled to the burst", t0 + 12, 1'b1, REASON_NONE);
    cyc += 100;
    check("a later step back keeps the bucket time", table_read(TABLE_ACCOUNT_STATE, 7, 0, exact, 10
          ) [303:240] == start + 2000 && exact);

    // A disabled order right after a WRITE of its account's state row keeps the written row.
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    written = table_read(TABLE_ACCOUNT_STATE, 7, 0, exact, 10);
    written[239:192] = '0;
    written[303:240] = start + 5000;
    start_write(7, written);
    t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S3, 7, 144, 64'h87, 100, 1, start + 9000);
    expect_order("order beside the WRITE", t0, 1'b0, REASON_GATE_DISABLED);
    cyc += 8;
    check("WRITE beside the order settles", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("WRITE beside the order took a window", model.state_access_check(cyc, complaint));
    cyc += 100;
    check("the written row stays", table_read(TABLE_ACCOUNT_STATE, 7, 0, exact, 10
          ) == written && exact);
    void'(write(REG_CONTROL, 1));
    cyc += 4;
    t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S3, 7, 144, 64'h88, 100, 1, start + 5000);
    expect_order("written account bucket is empty", t0, 1'b0, REASON_ACCOUNT_RATE);
    send(t0 + 4, ORDER_NEW, 0, S3, 7, 144, 64'h89, 100, 1, start + 5002);
    expect_order("two ns after the written bucket time", t0 + 4, 1'b1, REASON_NONE);

    // remove the accepted orders
    foreach (accepted[i]) begin
      order_step($sformatf("cancel of 0x%0h", accepted[i]), at_phase(0), ORDER_CANCEL, 0, S3, 7,
                 144, accepted[i], 0, 0, 1'b1, REASON_NONE);
      send_report($sformatf("cancel ack of 0x%0h", accepted[i]), REPORT_CANCEL_ACK, ORDER_CANCEL,
                  S3, 7, 144, accepted[i], 0, 0, REASON_NONE);
    end
  endfunction

  // Account 8 gets a maximum quantity of 10 at one commit and 1,000,000 back at the next
  function automatic void commits();
    bit exact;
    longint unsigned p;
    longint unsigned q;
    check("stage 5", table_command(
          TABLE_ACCOUNT,
          8,
          0,
          COMMAND_STAGE,
          account_image(
              3'd0,
              32'd5,
              64'h7FFF_FFFF_FFFF_FFFF,
              BIG[95:0],
              48'd1_000_000_000,
              48'd1_000_000_000,
              FAST_RATE,
              16'd1000)
          ) == RESP_OKAY);
    check("stage 10 over it", table_command(
          TABLE_ACCOUNT,
          8,
          0,
          COMMAND_STAGE,
          account_image(
              3'd0,
              32'd10,
              64'h7FFF_FFFF_FFFF_FFFF,
              BIG[95:0],
              48'd1_000_000_000,
              48'd1_000_000_000,
              FAST_RATE,
              16'd1000)
          ) == RESP_OKAY);
    begin
      row_image_t image = table_read(TABLE_ACCOUNT, 8, 0, exact);
      check("READ returns the open bank row", exact && image[35:4] == 10);
    end
    check("STATUS before the commit", read(REG_STATUS, exact) == 32'h9 && exact);

    p = at_phase(0) + 4;
    send(p - 4, ORDER_NEW, 0, S1, 8, 33, 64'h80, 100, 20, tod_at(p - 4));
    send(p, ORDER_NEW, 0, S1, 8, 33, 64'h81, 100, 20, tod_at(p));
    check("COMMIT two cycles after a phase-0 order", write(REG_COMMIT, 1
          ) == RESP_OKAY && cyc == p + 3);
    send(p + 4, ORDER_NEW, 0, S1, 8, 33, 64'h82, 100, 20, tod_at(p + 4));
    expect_order("order before the commit window", p - 4, 1'b1, REASON_NONE);
    check("old epoch", last_audit.epoch == 1);
    expect_order("phase-0 order reads at the boundary", p, 1'b0, REASON_MAX_QUANTITY);
    check("new epoch", last_audit.epoch == 2);
    expect_order("next order", p + 4, 1'b0, REASON_MAX_QUANTITY);

    // restore, with two more rows so that the drain is certainly busy one window later
    cyc = p + 4 + 300;
    check("stage restore", table_command(
          TABLE_ACCOUNT, 8, 0, COMMAND_STAGE, plain_account(3'd0, BIG[95:0])) == RESP_OKAY);
    check("stage account 7", table_command(
          TABLE_ACCOUNT, 7, 0, COMMAND_STAGE, plain_account(3'd0, BIG[95:0])) == RESP_OKAY);
    check("stage instrument 33", table_command(
          TABLE_INSTRUMENT, 33, 0, COMMAND_STAGE, plain_instrument(8'h00)) == RESP_OKAY);
    for (int row = 200; row < 217; row++) begin
      void'(table_command(TABLE_INSTRUMENT, row, 0, COMMAND_STAGE, '0));
    end
    q = at_phase(2);
    send(q, ORDER_NEW, 0, S1, 8, 33, 64'h83, 100, 20, tod_at(q));
    cyc = q + 2;
    check("COMMIT after a phase-2 order", write(REG_COMMIT, 1) == RESP_OKAY);
    send(q + 4, ORDER_NEW, 0, S1, 8, 33, 64'h84, 100, 20, tod_at(q + 4));
    expect_order("phase-2 order keeps the old limit", q, 1'b0, REASON_MAX_QUANTITY);
    expect_order("order after the boundary", q + 4, 1'b1, REASON_NONE);
    check("epoch 3 in force", last_audit.epoch == 3);
    cyc = q + 7;
    check("COMMIT while 20 rows drain is refused", write(REG_COMMIT, 1) == RESP_SLVERR);
    check("STATUS draining with bank 1 open", read(REG_STATUS, exact) == 32'hB && exact);
    check("EPOCH reads 3", read(REG_EPOCH, exact) == 3 && exact);
    void'(write(REG_CONTROL, 0));
    check("WRITE while draining is refused", table_command(
          TABLE_INSTRUMENT, 33, 0, COMMAND_WRITE, plain_instrument(8'h00)
          ) == RESP_SLVERR && cyc < q + 6 + 4 * 19);
    cyc += 2;
    check("TABLE_STATUS shows the refusal", read(REG_TABLE_STATUS, exact) == 32'h2 && exact);
    void'(write(REG_CONTROL, 1));
    cyc += 300;
    check("WRITE while enabled is refused", table_command(
          TABLE_INSTRUMENT, 33, 0, COMMAND_WRITE, plain_instrument(8'h00)) == RESP_SLVERR);
  endfunction

  function automatic void kills();
    bit exact;
    longint unsigned tw;
    longint unsigned tp;
    bit [255:0] beat;
    cancel_key_t key = {5'(S1), 64'h90};
    order_entry_t entry;

    // Account 9 killed over AXI4-Lite at tw, a phase-3 cycle
    void'(write(REG_KILL_ACCOUNT_INDEX, 9));
    cyc = at_phase(3);
    tw  = cyc;
    check("KILL_ACCOUNT write", write(REG_KILL_ACCOUNT, 1) == RESP_OKAY);
    send(tw, ORDER_NEW, 0, S1, 9, 33, 64'h90, 100, 1, tod_at(tw));
    send(tw + 1, ORDER_NEW, 0, S1, 9, 33, 64'h91, 100, 1, tod_at(tw + 1));
    expect_order("order at tw", tw, 1'b1, REASON_NONE);
    expect_order("order at tw + 1", tw + 1, 1'b0, REASON_KILL_ACCOUNT);
    check("order at tw is marked for a gate cancel", model.cancel_set.exists(key
          ) && model.cancel_set[key].allowed == 1 && model.cancel_set[key].required == 1 &&
              model.get_order(
          8'(S1), 64'h90, entry) && entry.cancel_requested && entry.cancel_pending);
    beat = cancel_beat(0, S1, 9, 33, 64'h90);
    check("gate cancel record matches", model.gate_cancel_seen(beat, '0, {32'd0, 1'b1}));
    send_report("exchange rejects the gate cancel", REPORT_REJECT, ORDER_CANCEL, S1, 9, 33, 64'h90,
                0, 0, REASON_NONE);
    check("rewalk asks for a second cancel",
          model.cancel_set[key].allowed == 2 && model.cancel_set[key].required == 2);
    check("second gate cancel matches", model.gate_cancel_seen(beat, '0, {32'd1, 1'b1}));
    check("no gate cancel missing", model.gate_cancels_missing() == 0);
    order_step("client cancel of a killed account", at_phase(0), ORDER_CANCEL, 0, S1, 9, 33, 64'h90,
               0, 0, 1'b0, REASON_KILL_ACCOUNT);

    // Global kill from the pin, first sampled high at tp
    cyc = at_phase(2);
    tp  = cyc;
    model.kill_pin_rise(tp);
    send(tp + 1, ORDER_NEW, 0, S1, 0, 33, 64'h92, 100, 1, tod_at(tp + 1));
    send(tp + 2, ORDER_NEW, 0, S1, 0, 33, 64'h93, 100, 1, tod_at(tp + 2));
    expect_order("order at tp + 1", tp + 1, 1'b1, REASON_NONE);
    expect_order("order at tp + 2", tp + 2, 1'b0, REASON_KILL_GLOBAL);
    check("open order 0x2 is marked", model.cancel_set.exists({5'(S0), 64'h2}
          ) && model.cancel_set[{5'(S0), 64'h2}].required == 1);
    check("order from the cycle after the pin is marked", model.cancel_set.exists({5'(S1), 64'h92}
          ));
    check("closed order 0x60 is not marked", !model.cancel_set.exists({5'(S1), 64'h60}));
    check("a missing cancel is reported", model.gate_cancels_missing() > 0);
    void'(write(REG_KILL_SESSION, 32'h4));
    new_order("global kill has priority over session", 0, S2, 0, 0, 64'h94, 100, 1, 1'b0,
              REASON_KILL_GLOBAL);

    // Clear after the pin falls
    model.kill_pin_fall(cyc);
    cyc += 4;
    void'(write(REG_KILL_GLOBAL, 0));
    cyc += 4;
    check("KILL_GLOBAL reads 0", read(REG_KILL_GLOBAL, exact) == 0 && exact);
    new_order("session kill after the clear", 0, S2, 0, 0, 64'h95, 100, 1, 1'b0,
              REASON_KILL_SESSION);
    order_step("cancel of an entry whose mark may not have landed", at_phase(0), ORDER_CANCEL, 0,
               S0, 1, 1, 64'h2, 0, 0, 1'b0, REASON_CANCEL_PENDING);
    check("that verdict is flagged not exact", !last_verdict.exact);
    check("cleared scope no longer requires its cancels",
          model.cancel_set[{5'(S0), 64'h2}].required == 0);
  endfunction

  function automatic void overflow_and_staging();
    bit exact;
    row_image_t image = '0;
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    image[191:96] = {{92{1'b1}}, 4'b0110};  // 2^96 - 10
    direct_write("account 11 with a one-token burst", TABLE_ACCOUNT, 11, account_image(
                 3'd0,
                 32'd1_000_000,
                 64'h7FFF_FFFF_FFFF_FFFF,
                 BIG[95:0],
                 48'd1_000_000_000,
                 48'd1_000_000_000,
                 SLOW_RATE,
                 16'd1
                 ));
    check("state WRITE while disabled", table_command(
          TABLE_ACCOUNT_STATE, 5, 0, COMMAND_WRITE, image) == RESP_OKAY);
    void'(write(REG_CONTROL, 1));
    cyc += 4;
    check("state WRITE while enabled is refused", table_command(
          TABLE_ACCOUNT_STATE, 5, 0, COMMAND_WRITE, image) == RESP_SLVERR);
    new_order("credit sum reaches 2^96", 0, S0, 5, 33, 64'hA0, 1, 10, 1'b0, REASON_CREDIT_OVERFLOW);
    begin
      longint unsigned t0 = at_phase(0);
      send(t0, ORDER_NEW, 0, S0, 11, 33, 64'hA1, 100, 1, tod_at(t0));
      expect_order("account bucket holds one token", t0, 1'b1, REASON_NONE);
      send(t0 + 4, ORDER_NEW, 0, S0, 11, 33, 64'hA2, 100, 1, tod_at(t0));
      expect_order("account bucket empty at the same tod", t0 + 4, 1'b0, REASON_ACCOUNT_RATE);
    end
    cyc += 60;
    image = table_read(TABLE_ACCOUNT_STATE, 5, 0, exact);
    check("account state 5 reads back",
          exact && image[191:96] == {{92{1'b1}}, 4'b0110} && image[95:0] == 0);

    // 64 rows fill a staging bank
    for (int row = 100; row < 164; row++) begin
      if (table_command(TABLE_INSTRUMENT, row, 0, COMMAND_STAGE, '0) != RESP_OKAY) begin
        check($sformatf("stage row %0d", row), 1'b0);
      end
    end
    check("65th row is refused", table_command(TABLE_INSTRUMENT, 164, 0, COMMAND_STAGE, '0
          ) == RESP_SLVERR);
    check("restaging a row is accepted", table_command(TABLE_INSTRUMENT, 100, 0, COMMAND_STAGE, '0
          ) == RESP_OKAY);
    check("row out of range is refused", table_command(TABLE_ACCOUNT, 64, 0, COMMAND_READ, '0
          ) == RESP_SLVERR);
    image = table_read(TABLE_INSTRUMENT, 1, 0, exact);
    check("instrument 1 reads from the table", exact && image[24:1] == 10 && image[56:25] == 5);
  endfunction

  // The testbench pops expectations from the front while a checkpoint is open, so a rollback must
  // take back only what was pushed since the checkpoint.
  function automatic void commit_after_pops();
    bit exact;
    longint unsigned p;
    bit [31:0] epoch_before;
    cyc += 8;
    check("COMMIT of the full bank", write(REG_COMMIT, 1) == RESP_OKAY);
    cyc += 4 * 70;
    check("stage account 8 with a maximum quantity of 5", table_command(
          TABLE_ACCOUNT,
          8,
          0,
          COMMAND_STAGE,
          account_image(
              3'd0,
              32'd5,
              64'h7FFF_FFFF_FFFF_FFFF,
              BIG[95:0],
              48'd1_000_000_000,
              48'd1_000_000_000,
              FAST_RATE,
              16'd1000)
          ) == RESP_OKAY);
    epoch_before = read(REG_EPOCH, exact);
    p = at_phase(0) + 4;
    send(p - 4, ORDER_NEW, 0, S1, 8, 33, 64'hB0, 100, 20, tod_at(p - 4));
    send(p, ORDER_NEW, 0, S1, 8, 33, 64'hB1, 100, 20, tod_at(p));
    expect_order("order before the checkpoint", p - 4, 1'b1, REASON_NONE);
    check("COMMIT after a pop from the front", write(REG_COMMIT, 1) == RESP_OKAY && cyc == p + 3);
    check("one verdict left after the rollback", model.verdict_q.size() == 1);
    check("one audit record left after the rollback", model.audit_q.size() == 1);
    expect_order("order at the boundary sees the new limit", p, 1'b0, REASON_MAX_QUANTITY);
    check("and the new epoch", last_audit.epoch == 8'(epoch_before + 1));
  endfunction

  // Gate cancels of one walk in set order, one lap back through set 0 per later kill
  function automatic void walk_order();
    int sets[3] = '{3, 9, 12};
    bit [63:0] ids[3];
    int unsigned set;
    int unsigned previous;
    foreach (sets[i]) begin
      ids[i] = 64'h1000;
      while (open_set_of(5'(S0), ids[i]) != sets[i]) ids[i]++;
      new_order($sformatf("open order in set %0d", sets[i]), 0, S0, 16, 33, ids[i], 100, 1, 1'b1,
                REASON_NONE);
    end
    cyc += 16;
    model.walk_seen_idle(cyc);
    void'(write(REG_KILL_ACCOUNT_INDEX, 16));
    void'(write(REG_KILL_ACCOUNT, 1));
    check("walk starts with set 3", model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[0]), set, previous) && set == 3);
    check("set 9 follows", model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[1]), set, previous));
    void'(write(REG_KILL_ACCOUNT_INDEX, 6));
    void'(write(REG_KILL_ACCOUNT, 1));
    check("set 12 follows", model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[2]), set, previous));
    check("a kill during the walk allows set 3 again", model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[0]), set, previous) && previous == 12);
    check("set 9 after it", model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[1]), set, previous));
    check("a second return to set 3 is out of order", !model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[0]), set, previous));

    cyc += 16;
    model.walk_seen_idle(cyc);
    void'(write(REG_KILL_SESSION, 32'h0000_0004 | 32'h1 << S3));
    check("a new walk starts again from set 0", model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[2]), set, previous) && previous == 0);
    check("and may not go back", !model.gate_cancel_in_order(
          cancel_beat(0, S0, 16, 33, ids[1]), set, previous));
    check("a walk is not due before it can show", !model.walk_due(cyc));
    check("a walk is due with more cancels missing than the skid buffer holds",
          model.gate_cancels_missing() > 9 && model.walk_due(cyc + 8));
  endfunction

  // Reports in every one of the 16 windows after a state-table command refuse it in the cycle
  // after the 16th, and an OKAY comes by the cycle after the fifth window past its slot.
  function automatic void access_bound();
    string complaint;
    bit exact;
    longint unsigned first;
    int busy_windows[6] = '{16, 15, 16, 15, 0, 16};
    bit [1:0] answers[6] = '{
        RESP_SLVERR,
        RESP_OKAY,
        RESP_OKAY,
        RESP_SLVERR,
        RESP_OKAY,
        RESP_SLVERR
    };
    int answer_offset[6] = '{64, 64, 64, 64, 64, 65};
    bit judged[6] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0};
    bit [31:0] data_before;
    cyc += 16;
    model.walk_seen_idle(cyc);
    void'(write(REG_TABLE_SELECT, TABLE_ACCOUNT_STATE));
    void'(write(REG_TABLE_ROW, 5));
    cyc += 2;
    data_before = read(REG_TABLE_DATA + 12, exact);
    foreach (answers[case_index]) begin
      check("state READ accepted", write(REG_TABLE_COMMAND, COMMAND_READ) == RESP_OKAY);
      first = model.config_cycle(cyc - 1);
      for (int window = 0; window < busy_windows[case_index]; window++) begin
        cyc = first + 4 * window + 1;
        send_report("report in a window after the command", REPORT_ACK, ORDER_NEW, S0, 60, 33,
                    64'hEE00 + window, 0, 0, REASON_UNKNOWN_ORDER);
      end
      cyc = first + answer_offset[case_index];
      check($sformatf("case %0d settles", case_index), access_done(
            cyc, answers[case_index], complaint));
      cyc += 4;
      check($sformatf("case %0d is judged as expected", case_index), model.state_access_check(
            cyc, complaint) == judged[case_index]);
      if (case_index == 0) begin
        check("TABLE_STATUS error after the refusal", read(REG_TABLE_STATUS, exact
              ) == 32'h2 && exact);
        check("TABLE_DATA kept by the refused READ", read(REG_TABLE_DATA + 12, exact
              ) == data_before && exact);
      end
      cyc += 8;
    end
  endfunction

  // A cancel that arrives in the cycle a kill is accepted applies before the walk can mark its
  // entry, so it is accepted and the walk leaves the entry to it.
  function automatic void kill_race();
    longint unsigned tw;
    bit [63:0] id = 64'h2000;
    cancel_key_t key;
    while (open_set_of(5'(S1), id) != 15) id++;
    key = {5'(S1), id};
    new_order("order before the kill", 0, S1, 8, 33, id, 100, 1, 1'b1, REASON_NONE);
    cyc += 16;
    model.walk_seen_idle(cyc);
    void'(write(REG_KILL_ACCOUNT_INDEX, 8));
    tw = cyc;
    check("kill of account 8", write(REG_KILL_ACCOUNT, 1) == RESP_OKAY);
    order_step("cancel in the cycle of the kill", tw, ORDER_CANCEL, 0, S1, 8, 33, id, 0, 0, 1'b1,
               REASON_NONE);
    void'(model.gate_cancels_missing());
    check("its entry needs no gate cancel", !model.cancel_set.exists(key
          ) || model.cancel_set[key].required == 0);
  endfunction

  // OPEN WALKER MARKS

  function automatic bit [63:0] id_in_set(int session, int set, bit [63:0] from);
    bit [63:0] id = from;
    while (open_set_of(5'(session), id) != set) id++;
    return id;
  endfunction

  function automatic bit cancel_counts(bit [63:0] id, int unsigned allowed, int unsigned required);
    cancel_key_t key = {5'(S0), id};
    return model.cancel_set.exists(key) && model.cancel_set[key].allowed == allowed &&
        model.cancel_set[key].required == required;
  endfunction

  function automatic bit gate_cancel(int account, bit [63:0] id);
    int unsigned set;
    int unsigned previous;
    bit [255:0] beat = cancel_beat(0, S0, account, 33, id);
    bit allowed = model.gate_cancel_seen(beat, '0, {model.gate_cancel_next, 1'b1});
    void'(model.gate_cancel_in_order(beat, set, previous));
    return allowed;
  endfunction

  function automatic bit gate_cancel_ordered(int account, bit [63:0] id);
    int unsigned set;
    int unsigned previous;
    bit [255:0] beat = cancel_beat(0, S0, account, 33, id);
    bit allowed = model.gate_cancel_seen(beat, '0, {model.gate_cancel_next, 1'b1});
    return model.gate_cancel_in_order(beat, set, previous) && allowed;
  endfunction

  function automatic bit marked(bit [63:0] id);
    order_entry_t entry;
    return model.get_order(8'(S0), id, entry) && entry.cancel_requested && entry.cancel_pending;
  endfunction

  function automatic int way_of(bit [63:0] id);
    bit exact;
    int set = open_set_of(5'(S0), id);
    for (int way = 0; way < WAYS; way++) begin
      row_image_t image = table_read(TABLE_OPEN_ORDER, set, way, exact);
      if (image[0] && image[69:6] == id) return way;
    end
    return -1;
  endfunction

  // Writes the entry back with both cancel flags clear, and leaves the command waiting for its slot
  // unless `settle` is set.
  function automatic void write_unmarked(string name, bit [63:0] id, bit settle = 1'b1);
    order_entry_t entry;
    row_image_t image = '0;
    int way = way_of(id);
    bit [1:0] response;
    check({name, ": entry found"}, way >= 0 && model.get_order(8'(S0), id, entry));
    entry.cancel_requested = 1'b0;
    entry.cancel_pending = 1'b0;
    image[ORDER_ENTRY_BITS-1:0] = entry;
    for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
      void'(write(REG_TABLE_DATA + 12'(4 * word), image[32*word+:32]));
    end
    void'(write(REG_TABLE_SELECT, TABLE_OPEN_ORDER));
    void'(write(REG_TABLE_ROW, {6'b0, 2'(way), 24'(open_set_of(5'(S0), id))}));
    response = write(REG_TABLE_COMMAND, COMMAND_WRITE);
    check({name, ": WRITE"}, response == RESP_OKAY);
    if (settle) settle_access(response);
  endfunction

  // Accounts 12 to 14 hold orders of session 0 in the sets named below and nothing else.
  function automatic void open_marks();
    int sets[6] = '{2, 9, 5, 13, 1, 7};
    int accounts[6] = '{12, 12, 13, 13, 13, 14};
    bit [63:0] ids[6];
    order_entry_t entry;
    longint unsigned relap;
    string complaint;
    int killed[4] = '{6, 8, 9, 16};  // accounts killed by the earlier steps
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    direct_write("account 12", TABLE_ACCOUNT, 12, plain_account(3'd0, BIG[95:0]));
    direct_write("account 13", TABLE_ACCOUNT, 13, plain_account(3'd0, BIG[95:0]));
    direct_write("account 14", TABLE_ACCOUNT, 14, plain_account(3'd0, BIG[95:0]));
    void'(write(REG_CONTROL, 1));
    cyc += 4;
    foreach (sets[i]) begin
      ids[i] = id_in_set(S0, sets[i], 64'h3000);
      new_order($sformatf("order in set %0d", sets[i]), 0, S0, accounts[i], 33, ids[i], 100, 1,
                1'b1, REASON_NONE);
    end

    // A new kill meets the mark left open by a clear: one cancel in all
    cyc += 16;
    model.walk_seen_idle(cyc);
    void'(write(REG_KILL_ACCOUNT_INDEX, 12));
    void'(write(REG_KILL_ACCOUNT, 1));
    cyc += 4;
    void'(model.gate_cancels_missing());
    check("kill marks the entry in set 2", cancel_counts(ids[0], 1, 1));
    void'(write(REG_KILL_ACCOUNT, 0));
    cyc += 4;
    check("clear leaves its mark open", cancel_counts(ids[0], 1, 0));
    void'(write(REG_KILL_ACCOUNT, 1));
    cyc += 4;
    void'(model.gate_cancels_missing());
    check("a new kill settles the open mark with one cancel", cancel_counts(ids[0], 1, 1));
    check("that cancel is accepted", gate_cancel(12, ids[0]));
    check("a second cancel is not", !gate_cancel(12, ids[0]));
    void'(write(REG_KILL_ACCOUNT, 0));
    cyc += 4;
    check("the unsent mark in set 9 is open again", cancel_counts(ids[1], 1, 0));

    // A write back during a walk starts another lap, which marks the entry once more
    cyc += 16;
    model.walk_seen_idle(cyc);
    void'(write(REG_KILL_ACCOUNT_INDEX, 13));
    void'(write(REG_KILL_ACCOUNT, 1));
    cyc += 4;
    check("cancel of set 1", gate_cancel(13, ids[4]));
    check("cancel of set 5", gate_cancel(13, ids[2]));
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    relap = model.relap_cycle;
    write_unmarked("write back in set 1", ids[4]);
    check("the WRITE grants a lap", model.relap_known && model.relap_cycle > relap);
    check("set 1 requires exactly one more cancel", cancel_counts(ids[4], 2, 2) && marked(ids[4]));
    check("which may come back through set 1", gate_cancel_ordered(13, ids[4]));
    write_unmarked("write back in set 5", ids[2]);
    check("set 5 requires exactly one more cancel", cancel_counts(ids[2], 2, 2) && marked(ids[2]));

    // A write back before the entry's cancel has left may meet the visit after its slot
    write_unmarked("write back in set 13 before its cancel", ids[3]);
    check("set 13 requires one cancel and allows two", cancel_counts(ids[3], 2, 1) && marked(ids[3]
          ));
    check("first cancel of set 13", gate_cancel_ordered(13, ids[3]));
    check("second cancel of set 5", gate_cancel_ordered(13, ids[2]));
    check("second cancel of set 13", gate_cancel_ordered(13, ids[3]));
    check("a third cancel of set 13 is refused", !gate_cancel(13, ids[3]));

    // A write back outside the killed scopes marks nothing
    write_unmarked("write back in set 2 of a cleared account", ids[0]);
    check("set 2 stays unmarked", cancel_counts(ids[0], 1, 1) && !marked(ids[0]));

    // A refused WRITE takes its mark back
    write_unmarked("write back in set 1 refused later", ids[4], 1'b0);
    check("set 1 is marked for the WRITE", cancel_counts(ids[4], 3, 3) && marked(ids[4]));
    cyc += 8;
    check("the WRITE is refused", refuse_now(cyc, complaint));
    check("set 1 keeps its two cancels", cancel_counts(ids[4], 2, 2) && marked(ids[4]));

    // A kill while a WRITE waits may meet the old row first
    write_unmarked("write back in set 7 before its kill", ids[5], 1'b0);
    check("set 7 is not marked before its kill", !model.cancel_set.exists({5'(S0), ids[5]}
          ) && !marked(ids[5]));
    void'(write(REG_KILL_ACCOUNT_INDEX, 14));
    void'(write(REG_KILL_ACCOUNT, 1));
    cyc += 4;
    void'(model.gate_cancels_missing());
    check("the kill requires one cancel of set 7 and allows two", cancel_counts(ids[5], 2, 1
          ) && marked(ids[5]));
    settle_access(RESP_OKAY);
    check("cancel of set 7", gate_cancel(14, ids[5]));
    void'(write(REG_KILL_ACCOUNT, 0));
    void'(write(REG_KILL_ACCOUNT_INDEX, 13));
    void'(write(REG_KILL_ACCOUNT, 0));

    // A WRITE while no kill bit is set starts nothing
    void'(write(REG_KILL_SESSION, 0));
    foreach (killed[i]) begin
      void'(write(REG_KILL_ACCOUNT_INDEX, killed[i]));
      void'(write(REG_KILL_ACCOUNT, 0));
    end
    cyc += 4;
    relap = model.relap_cycle;
    write_unmarked("write back in set 5 with no kill", ids[2]);
    check("no lap with no kill", model.relap_cycle == relap);
    check("set 5 is left unmarked", !marked(ids[2]) && cancel_counts(ids[2], 2, 2));

    // A new kill after the write back marks it again for certain
    void'(write(REG_KILL_SESSION, 32'h1 << S0 | 32'h1 << S2 | 32'h1 << S3));
    cyc += 4;
    void'(model.gate_cancels_missing());
    check("the new lap requires the third cancel", cancel_counts(ids[2], 3, 3) && marked(ids[2]));
    check("third cancel of set 5", gate_cancel(13, ids[2]));
    check("a fourth is refused", !gate_cancel(13, ids[2]));
    void'(write(REG_KILL_SESSION, 32'h1 << S2 | 32'h1 << S3));
    foreach (killed[i]) begin
      void'(write(REG_KILL_ACCOUNT_INDEX, killed[i]));
      void'(write(REG_KILL_ACCOUNT, 1));
    end
    void'(write(REG_CONTROL, 1));
    cyc += 4;
  endfunction

  function automatic row_image_t state_row(bit [95:0] open_notional);
    row_image_t image = '0;
    image[95:0] = open_notional;
    return image;
  endfunction

  // Starts a state WRITE without settling it.
  function automatic void start_write(int row, row_image_t image);
    for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
      void'(write(REG_TABLE_DATA + 12'(4 * word), image[32*word+:32]));
    end
    void'(write(REG_TABLE_SELECT, TABLE_ACCOUNT_STATE));
    void'(write(REG_TABLE_ROW, row));
    check("WRITE accepted", write(REG_TABLE_COMMAND, COMMAND_WRITE) == RESP_OKAY);
  endfunction

  // A WRITE refused after a checkpoint or a branch was taken must not come back with it.
  function automatic void refused_write_kept();
    string complaint;
    bit exact;
    longint unsigned t0;
    bit [63:0] id = id_in_set(S0, 9, 64'h3000);

    // through a COMMIT checkpoint
    cyc += 300;
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    start_write(40, state_row(96'd77));
    t0 = at_phase(0);
    send(t0, ORDER_NEW, 0, S0, 12, 33, 64'h3100, 100, 1, tod_at(t0));
    check("WRITE refused after the order", refuse_now(cyc, complaint));
    cyc = t0 + 3;
    check("COMMIT before the order's configuration read", write(REG_COMMIT, 1) == RESP_OKAY);
    expect_order("order while disabled", t0, 1'b0, REASON_GATE_DISABLED);
    cyc += 60;
    check("row 40 keeps its value after the rollback",
          table_read(TABLE_ACCOUNT_STATE, 40, 0, exact)[95:0] == 0 && exact);

    // through an open walker mark whose order shows no mark
    start_write(41, state_row(96'd88));
    void'(write(REG_CONTROL, 1));
    cyc += 4;
    t0 = at_phase(0);
    send(t0, ORDER_CANCEL, 0, S0, 12, 33, id, 0, 0, tod_at(t0));
    check("cancel of the open mark waits on the gate", model.verdict_q.size() == 1 &&
          !model.verdict_q[0].exact && model.verdict_q[0].reason == REASON_CANCEL_PENDING);
    cyc += 8;
    check("WRITE refused while the mark is open", refuse_now(cyc, complaint));
    cyc = t0 + 32;
    check("the gate accepts the cancel", model.settle_open_verdict(cyc, 1'b1, REASON_NONE));
    expect_order("cancel taken unmarked", t0, 1'b1, REASON_NONE);
    cyc += 60;
    check("row 41 keeps its value after the replay",
          table_read(TABLE_ACCOUNT_STATE, 41, 0, exact)[95:0] == 0 && exact);
  endfunction

  // WRITES AND VISIT SLOTS

  // Last cycle of the window whose report slot the last state-table command took.
  function automatic longint unsigned command_slot();
    return model.command_slots[$] + 3;
  endfunction

  // The visit slot of a gate cancel, as its audit record gives it.
  function automatic bit visit(int account, bit [63:0] id, bit [31:0] sequence_number,
                               longint unsigned slot_cycle);
    audit_record_t record = '0;
    string complaint;
    record.kind = AUDIT_CANCEL;
    record.session = 5'(S0);
    record.account = 16'(account);
    record.client_order_id = id;
    record.sequence_number = sequence_number;
    return model.gate_cancel_visit(sequence_number, record, slot_cycle, complaint);
  endfunction

  // A gate cancel on egress, then the slot of its visit.
  function automatic bit cancel_from(int account, bit [63:0] id, longint unsigned slot_cycle);
    bit [31:0] sequence_number = model.gate_cancel_next;
    bit allowed = gate_cancel(account, id);
    return visit(account, id, sequence_number, slot_cycle) && allowed;
  endfunction

  function automatic void kill_account(int account, bit value);
    void'(write(REG_KILL_ACCOUNT_INDEX, account));
    void'(write(REG_KILL_ACCOUNT, value));
    cyc += 4;
    void'(model.gate_cancels_missing());
  endfunction

  // Accounts 20 to 25 hold orders of session 0 in the sets named below and nothing else.
  function automatic void write_visits();
    int sets[10] = '{4, 6, 10, 12, 0, 5, 8, 11, 2, 13};
    int accounts[10] = '{20, 21, 22, 23, 23, 24, 24, 25, 26, 26};
    bit [63:0] ids[10];
    bit [31:0] sequence_number;
    longint unsigned slot;
    longint unsigned cleared;
    int unsigned set;
    int unsigned previous;
    string complaint;
    cyc += 300;
    model.walk_seen_idle(cyc);
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    for (int account = 20; account <= 26; account++)
    direct_write($sformatf("account %0d", account), TABLE_ACCOUNT, account, plain_account(
                 3'd0, BIG[95:0]));
    void'(write(REG_CONTROL, 1));
    cyc += 4;
    foreach (sets[i]) begin
      ids[i] = id_in_set(S0, sets[i], 64'h5000);
      new_order($sformatf("order of account %0d in set %0d", accounts[i], sets[i]), 0, S0,
                accounts[i], 33, ids[i], 100, 1, 1'b1, REASON_NONE);
    end

    // First cancel after the WRITE from a visit before its slot: a second one is required
    kill_account(20, 1'b1);
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    write_unmarked("write back in set 3 before its cancel", ids[0]);
    slot = command_slot();
    check("set 3 requires one cancel and allows two", cancel_counts(ids[0], 2, 1));
    check("cancel of set 3 from a visit before the slot", cancel_from(20, ids[0], slot - 8));
    check("set 3 now requires the second cancel", cancel_counts(ids[0], 2, 2));
    check("second cancel of set 3", cancel_from(20, ids[0], slot + 8));
    check("a third is refused", !gate_cancel(20, ids[0]));

    // From a visit after the slot, with the audit record ahead of egress: that cancel is the only one
    kill_account(21, 1'b1);
    write_unmarked("write back in set 6 before its cancel", ids[1]);
    slot = command_slot();
    check("visit of set 6 after the slot", visit(21, ids[1], model.gate_cancel_next, slot + 12));
    check("cancel of set 6", gate_cancel(21, ids[1]));
    check("set 6 allows no second cancel", cancel_counts(ids[1], 1, 1));
    check("a second cancel of set 6 is refused", !gate_cancel(21, ids[1]));

    // A kill while the WRITE waits, met first by a visit before the slot
    write_unmarked("write back in set 10 before its kill", ids[2], 1'b0);
    kill_account(22, 1'b1);
    check("the kill requires one cancel of set 10 and allows two", cancel_counts(ids[2], 2, 1));
    settle_access(RESP_OKAY);
    slot = command_slot();
    check("cancel of the old row from a visit before the slot", cancel_from(22, ids[2], slot - 4));
    check("set 10 now requires two", cancel_counts(ids[2], 2, 2));
    check("cancel of the written row", gate_cancel(22, ids[2]));

    // A refused WRITE grants no lap
    cyc += 300;
    model.walk_seen_idle(cyc);
    kill_account(23, 1'b1);
    check("cancel of set 1", gate_cancel_ordered(23, ids[4]));
    check("cancel of set 12", gate_cancel_ordered(23, ids[3]));
    write_unmarked("write back in set 1 refused later", ids[4], 1'b0);
    cyc += 8;
    check("refused with no return through set 0", refuse_now(cyc, complaint));
    check("so set 1 may not come back", !model.gate_cancel_in_order(
          cancel_beat(0, S0, 23, 33, ids[4]), set, previous));
    cyc += 300;
    model.walk_seen_idle(cyc);
    kill_account(26, 1'b1);
    check("cancel of set 2", gate_cancel_ordered(26, ids[8]));
    check("cancel of set 13", gate_cancel_ordered(26, ids[9]));
    write_unmarked("write back in set 2 refused after its return", ids[8], 1'b0);
    check("the WRITE's lap lets set 2 come back", gate_cancel_ordered(26, ids[8]));
    cyc += 8;
    check("the refusal finds the return on its lap", !refuse_now(cyc, complaint));

    // Visits sample the kill bits 10 and 12 cycles after their slot
    kill_account(24, 1'b1);
    check("cancel of set 5", cancel_from(24, ids[5], cyc));
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    write_unmarked("write back in set 5 after its cancel", ids[5]);
    check("set 5 requires its second cancel", cancel_counts(ids[5], 2, 2));
    void'(write(REG_KILL_ACCOUNT_INDEX, 24));
    cleared = cyc;
    void'(write(REG_KILL_ACCOUNT, 0));
    cyc += 4;
    check("the clear leaves set 5 open", cancel_counts(ids[5], 2, 1));
    check("a visit sampling the set bit at 10 may mark", visit(24, ids[5], 999, cleared - 9));
    check("one sampling the clear at 10 and 12 may not", !visit(24, ids[5], 999, cleared - 8));
    check("cancel of set 8 from a visit before the clear", cancel_from(24, ids[6], cleared - 10));
    check("the cancel of set 5 from a visit after the clear is refused", !cancel_from(
          24, ids[5], cleared + 4));

    // A new kill meets an open mark while a WRITE waits on its first cancel
    kill_account(25, 1'b1);
    write_unmarked("write back in set 9 before its cancel", ids[7]);
    kill_account(25, 1'b0);
    check("the clear leaves set 9 open", cancel_counts(ids[7], 2, 0));
    kill_account(25, 1'b1);
    check("the new kill requires one of up to two cancels", cancel_counts(ids[7], 2, 1));

    for (int account = 20; account <= 26; account++) kill_account(account, 1'b0);
    void'(write(REG_CONTROL, 1));
    cyc += 4;
  endfunction

  // Account 30 holds one order of 10 at 100 on instrument 33, so a fill of 2 moves 200 from its
  // open notional to its executed notional. Reports before a WRITE's slot apply to the row it
  // found, and the written image replaces what they left.
  function automatic void write_over_reports();
    string complaint;
    bit exact;
    longint unsigned first;
    row_image_t image;
    bit [63:0] id = id_in_set(S1, 15, 64'h6000);
    cyc += 300;
    model.walk_seen_idle(cyc);
    void'(write(REG_CONTROL, 0));
    cyc += 4;
    direct_write("account 30", TABLE_ACCOUNT, 30, plain_account(3'd0, BIG[95:0]));
    void'(write(REG_CONTROL, 1));
    cyc += 4;
    new_order("order of account 30", 0, S1, 30, 33, id, 100, 10, 1'b1, REASON_NONE);
    void'(write(REG_CONTROL, 0));
    cyc += 4;

    // A fill in the first window after the WRITE and an unknown report in the second
    start_write(30, state_row(96'd5000));
    first = model.config_cycle(cyc - 1);
    cyc = first + 1;
    send_report("fill ahead of the WRITE", REPORT_PARTIAL_FILL, ORDER_NEW, S1, 30, 33, id, 100,
                2, REASON_NONE);
    check("the fill sees the row before the WRITE",
          last_audit.credit_before == 96'd1000 && last_audit.credit_after == 96'd1000);
    cyc = first + 5;
    send_report("unknown report in the second window", REPORT_ACK, ORDER_NEW, S0, 60, 33, 64'hEF00,
                0, 0, REASON_UNKNOWN_ORDER);
    cyc = first + 32;
    check("WRITE behind two reports answers", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("WRITE behind two reports takes the third window", model.state_access_check(
          cyc, complaint) && model.command_slots[$] == first + 8);
    cyc += 60;
    image = table_read(TABLE_ACCOUNT_STATE, 30, 0, exact, 10);
    check("the WRITE replaces what the fill left", image[303:0] == state_row(96'd5000)[303:0] &&
          exact);

    // A fill in the window after the WRITE's slot
    start_write(30, state_row(96'd6000));
    first = model.config_cycle(cyc - 1);
    cyc = first + 5;
    send_report("fill after the WRITE", REPORT_PARTIAL_FILL, ORDER_NEW, S1, 30, 33, id, 100, 2,
                REASON_NONE);
    check("the fill sees the written row",
          last_audit.credit_before == 96'd6000 && last_audit.credit_after == 96'd6000);
    cyc = first + 24;
    check("WRITE in the first window answers", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("WRITE in the first window is judged", model.state_access_check(cyc, complaint));
    cyc += 60;
    image = table_read(TABLE_ACCOUNT_STATE, 30, 0, exact, 10);
    check("the fill applies to the written row",
          image[95:0] == 96'd5800 && image[191:96] == 96'd200 && exact);

    // A refused WRITE keeps the fill of its first window
    start_write(30, state_row(96'd9000));
    first = model.config_cycle(cyc - 1);
    for (int window = 0; window < 16; window++) begin
      cyc = first + 4 * window + 1;
      if (window == 0)
        send_report("fill ahead of a refused WRITE", REPORT_PARTIAL_FILL, ORDER_NEW, S1, 30, 33,
                    id, 100, 2, REASON_NONE);
      else
        send_report("unknown report holding the WRITE", REPORT_ACK, ORDER_NEW, S0, 60, 33,
                    64'hEF00 + window, 0, 0, REASON_UNKNOWN_ORDER);
    end
    cyc = first + 64;
    check("WRITE behind 16 reports refused", access_done(cyc, RESP_SLVERR, complaint));
    cyc += 4;
    check("refused WRITE is judged", model.state_access_check(cyc, complaint));
    cyc += 60;
    image = table_read(TABLE_ACCOUNT_STATE, 30, 0, exact, 10);
    check("the refused WRITE leaves the fill in place",
          image[95:0] == 96'd5600 && image[191:96] == 96'd400 && exact);
    void'(write(REG_CONTROL, 1));
    cyc += 4;
  endfunction

  // REGISTER READS MEETING WRITES AND COMMANDS

  // A kill bit written in cycle tw reads back new from a read taken in tw + 1.
  function automatic void kill_reads();
    bit exact;
    longint unsigned tw;
    cyc += 16;
    void'(write(REG_KILL_ACCOUNT_INDEX, 50));
    tw = cyc;
    void'(write(REG_KILL_ACCOUNT, 1));
    cyc = tw;
    check("KILL_ACCOUNT read in the cycle of its write is old", read(REG_KILL_ACCOUNT, exact
          ) == 0 && exact);
    check("KILL_ACCOUNT read one cycle after its write is new", read(REG_KILL_ACCOUNT, exact
          ) == 1 && exact);
    tw = cyc;
    void'(write(REG_KILL_SESSION, 32'h1 << 31));
    check("KILL_SESSION read one cycle after its write is new", read(REG_KILL_SESSION, exact
          ) == 32'h1 << 31 && exact);
    cyc += 8;
    tw = cyc;
    void'(write(REG_KILL_SESSION, 0));
    cyc = tw;
    check("KILL_SESSION read in the cycle of its clear is set", read(REG_KILL_SESSION, exact
          ) == 32'h1 << 31 && exact);
    check("KILL_SESSION read one cycle after its clear is clear", read(REG_KILL_SESSION, exact
          ) == 0 && exact);
    void'(write(REG_KILL_ACCOUNT, 0));
    check("KILL_ACCOUNT read one cycle after its clear is clear", read(REG_KILL_ACCOUNT, exact
          ) == 0 && exact);
    cyc += 16;
    model.walk_seen_idle(cyc);
  endfunction

  // TABLE_STATUS and TABLE_DATA by the write response of a state READ: busy from tw + 1, and the
  // result from tb - 1 on. A refused READ leaves TABLE_DATA as it was.
  function automatic void command_reads();
    string complaint;
    read_expect_t status[4];
    read_expect_t data[4];
    bit [1:0] response;
    bit [31:0] value;
    bit [31:0] care;
    longint unsigned tw;
    longint unsigned first;
    longint unsigned answer;
    row_image_t image;
    bit exact;
    cyc += 16;
    image = table_read(TABLE_ACCOUNT_STATE, 30, 0, exact);
    check("account state 30 reads exactly", exact);
    void'(write(REG_TABLE_DATA, 32'hDEAD_0000));
    cyc += 2;

    // answered OKAY in the cycle after the second window
    tw = cyc;
    check("READ accepted", write(REG_TABLE_COMMAND, COMMAND_READ) == RESP_OKAY);
    first  = model.config_cycle(tw);
    answer = first + 8;
    model.axil_read(tw, REG_TABLE_STATUS, status[0], response);
    model.axil_read(tw, REG_TABLE_DATA, data[0], response);
    model.axil_read(tw + 1, REG_TABLE_STATUS, status[1], response);
    model.axil_read(tw + 1, REG_TABLE_DATA, data[1], response);
    cyc = answer - 2;
    model.axil_read(answer - 2, REG_TABLE_STATUS, status[2], response);
    model.axil_read(answer - 2, REG_TABLE_DATA, data[2], response);
    model.axil_read(answer - 1, REG_TABLE_STATUS, status[3], response);
    model.axil_read(answer - 1, REG_TABLE_DATA, data[3], response);
    cyc = answer;
    check("READ answered", access_done(answer, RESP_OKAY, complaint));
    model.read_result(status[0], tw, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_STATUS in the command's cycle is not busy", value == 0 && care == '1);
    model.read_result(data[0], tw, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_DATA in the command's cycle is old", value == 32'hDEAD_0000 && care == '1);
    model.read_result(status[1], tw + 1, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_STATUS from tw + 1 is busy", value == 32'h1 && care == '1);
    model.read_result(data[1], tw + 1, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_DATA from tw + 1 is old", value == 32'hDEAD_0000 && care == '1);
    model.read_result(status[2], answer - 2, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_STATUS at tb - 2 is busy", value == 32'h1 && care == '1);
    model.read_result(data[2], answer - 2, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_DATA at tb - 2 is old", value == 32'hDEAD_0000 && care == '1);
    model.read_result(status[3], answer - 1, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_STATUS at tb - 1 is done", value == 0 && care == '1);
    model.read_result(data[3], answer - 1, 1'b1, answer, RESP_OKAY, value, care);
    check("TABLE_DATA at tb - 1 holds the row", value == image[31:0] && care == '1);
    model.read_result(status[3], answer - 1, 1'b0, 0, RESP_OKAY, value, care);
    check("TABLE_STATUS is busy while no response shows", value == 32'h1 && care == '1);
    cyc += 4;
    check("READ judged", model.state_access_check(cyc, complaint));
    check("TABLE_DATA later holds the row", read(REG_TABLE_DATA, exact) == image[31:0] && exact);

    // refused behind a report in each of the 16 windows
    void'(write(REG_TABLE_DATA, 32'hBEEF_0000));
    cyc += 2;
    tw = cyc;
    check("READ accepted", write(REG_TABLE_COMMAND, COMMAND_READ) == RESP_OKAY);
    first = model.config_cycle(tw);
    for (int window = 0; window < 16; window++) begin
      cyc = first + 4 * window + 1;
      send_report("report holding the READ", REPORT_ACK, ORDER_NEW, S0, 60, 33, 64'hEA00 + window,
                  0, 0, REASON_UNKNOWN_ORDER);
    end
    answer = first + 64;
    model.axil_read(answer - 1, REG_TABLE_STATUS, status[0], response);
    model.axil_read(answer - 1, REG_TABLE_DATA, data[0], response);
    cyc = answer;
    check("READ refused", access_done(answer, RESP_SLVERR, complaint));
    model.read_result(status[0], answer - 1, 1'b1, answer, RESP_SLVERR, value, care);
    check("TABLE_STATUS at tb - 1 shows the refusal", value == 32'h2 && care == '1);
    model.read_result(data[0], answer - 1, 1'b1, answer, RESP_SLVERR, value, care);
    check("TABLE_DATA at tb - 1 keeps its value", value == 32'hBEEF_0000 && care == '1);
    cyc += 4;
    check("refused READ judged", model.state_access_check(cyc, complaint));
    check("TABLE_STATUS later shows the refusal", read(REG_TABLE_STATUS, exact) == 32'h2 && exact);
  endfunction

  // EPOCH and STATUS.open bank change from a read taken at B - 1, and STATUS.draining with them
  // when the bank holds rows to drain.
  function automatic void commit_reads();
    bit exact;
    bit [31:0] care;
    bit [31:0] epoch;
    bit [31:0] status;
    bit [31:0] value;
    longint unsigned tw;
    longint unsigned boundary;
    cyc += 300;
    check("stage account 62", table_command(
          TABLE_ACCOUNT, 62, 0, COMMAND_STAGE, plain_account(3'd0, BIG[95:0])) == RESP_OKAY);
    check("stage account 63", table_command(
          TABLE_ACCOUNT, 63, 0, COMMAND_STAGE, plain_account(3'd0, BIG[95:0])) == RESP_OKAY);
    epoch  = read(REG_EPOCH, exact);
    status = read_masked(REG_STATUS, care);
    check("STATUS after a kill fixes every bit but walking", care == ~(32'h1 << STATUS_WALKING));
    cyc = at_phase(1);
    tw  = cyc;
    check("COMMIT at phase 1", write(REG_COMMIT, 1) == RESP_OKAY);
    boundary = model.config_cycle(tw + 1);
    check("boundary is the first phase-0 cycle from tw + 2", boundary == tw + 3);
    cyc = boundary - 2;
    check("EPOCH at B - 2 is old", read(REG_EPOCH, exact) == epoch && exact);
    cyc   = boundary - 2;
    value = read_masked(REG_STATUS, care);
    check("STATUS at B - 2 is old",
          (value & care) == (status & care) && care[STATUS_OPEN_BANK] && care[STATUS_DRAINING]);
    check("EPOCH at B - 1 is new", read(REG_EPOCH, exact) == epoch + 1 && exact);
    cyc = boundary - 1;
    value = read_masked(REG_STATUS, care);
    status[STATUS_OPEN_BANK] = !status[STATUS_OPEN_BANK];
    status[STATUS_DRAINING] = 1'b1;
    check("STATUS at B - 1 shows the new bank and its drain",
          (value & care) == (status & care) && care[STATUS_OPEN_BANK] && care[STATUS_DRAINING]);
  endfunction

  // A command answered before the next one was accepted is judged once its windows have ended:
  // late, answered before a report of its slot's window, or in time.
  function automatic void early_command_judged();
    string complaint;
    longint unsigned tw;
    longint unsigned first;
    longint unsigned answer;
    cyc += 300;
    void'(write(REG_TABLE_SELECT, TABLE_ACCOUNT_STATE));
    void'(write(REG_TABLE_ROW, 30));

    // one cycle past the bound
    tw = cyc;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    first = model.config_cycle(tw);
    answer = first + 6 * 4 + 1;
    cyc = answer;
    check("late READ settles", access_done(answer, RESP_OKAY, complaint));
    cyc = answer + 1;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    check("late READ not judged before its windows end", model.state_access_check(
          answer + 3, complaint));
    check("late READ judged late although the next command came at once", !model.state_access_check(
          answer + 4, complaint) && complaint != "");
    first = model.config_cycle(answer + 1);
    cyc   = first + 8;
    check("next READ settles", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("next READ judged", model.state_access_check(cyc, complaint));

    // answered inside the second window, whose report comes after the next command
    cyc += 8;
    tw = cyc;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    first = model.config_cycle(tw);
    cyc   = first + 1;
    send_report("report in the first window", REPORT_ACK, ORDER_NEW, S0, 60, 33, 64'hEB00, 0, 0,
                REASON_UNKNOWN_ORDER);
    answer = first + 5;
    cyc = answer;
    check("early READ settles", access_done(answer, RESP_OKAY, complaint));
    cyc = answer + 1;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    cyc = first + 7;
    send_report("report at the end of the second window", REPORT_ACK, ORDER_NEW, S0, 60, 33,
                64'hEB01, 0, 0, REASON_UNKNOWN_ORDER);
    check("READ answered before its slot is judged so", !model.state_access_check(
          answer + 4, complaint) && complaint != "");
    first = model.config_cycle(answer + 1);
    cyc   = first + 8;
    check("next READ settles", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("next READ judged", model.state_access_check(cyc, complaint));

    // in time
    cyc += 8;
    tw = cyc;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    first = model.config_cycle(tw);
    answer = first + 8;
    cyc = answer;
    check("READ in time settles", access_done(answer, RESP_OKAY, complaint));
    cyc = answer + 1;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    check("READ in time judged although the next command came at once", model.state_access_check(
          answer + 4, complaint));
    first = model.config_cycle(answer + 1);
    cyc   = first + 8;
    check("next READ settles", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("next READ judged", model.state_access_check(cyc, complaint));
  endfunction

  // A READ is placed after every event of the windows before its slot. Account 30 holds an order of
  // 10 at 100, so a fill of 2 moves 200 from its open to its executed notional.
  function automatic void read_place();
    string complaint;
    bit exact;
    longint unsigned tw;
    longint unsigned first;
    row_image_t unfilled;
    row_image_t filled;
    bit [63:0] id = id_in_set(S1, 15, 64'h6000);
    cyc += 100;
    model.start_history();
    unfilled = table_read(TABLE_ACCOUNT_STATE, 30, 0, exact);
    check("account state 30 before the fill", exact);
    filled = unfilled;
    filled[95:0] = unfilled[95:0] - 96'd200;
    filled[191:96] = unfilled[191:96] + 96'd200;
    cyc += 8;
    tw = cyc;
    void'(write(REG_TABLE_COMMAND, COMMAND_READ));
    first = model.config_cycle(tw);
    cyc   = first + 1;
    send_report("fill in the first window", REPORT_PARTIAL_FILL, ORDER_NEW, S1, 30, 33, id, 100, 2,
                REASON_NONE);
    cyc = first + 16;
    check("READ behind the fill settles", access_done(cyc, RESP_OKAY, complaint));
    cyc += 4;
    check("READ takes the second window", model.state_access_check(cyc, complaint
          ) && model.command_slots[$] == first + 4);
    check("READ shows the fill of the window before its slot", model.state_read_matches(filled));
    check("READ cannot show the row before that fill", !model.state_read_matches(unfilled));
  endfunction

  initial begin
    // The hand-computed set indices and row limits are those of the test build.
    if (OPEN_SETS != 16 || POSITION_SETS != 16 || ACCOUNTS != 64) begin
      $fatal(1, "model self-test needs the test build (+define+ERD_SIZE_SMALL)");
    end
    passed = 0;
    failed = 0;
    orders_sent = 0;
    reports_sent = 0;
    model = new();
    layout_checks();
    before_init();
    configure();
    disabled_orders();
    first_accept();
    static_rejects();
    open_order_rules();
    exposure_limits();
    cancel_rules();
    replace_sequence();
    token_buckets();
    disabled_buckets();
    commits();
    kills();
    overflow_and_staging();
    commit_after_pops();
    walk_order();
    access_bound();
    kill_race();
    open_marks();
    refused_write_kept();
    write_visits();
    write_over_reports();
    kill_reads();
    command_reads();
    commit_reads();
    early_command_judged();
    read_place();
    check("model invariants held", model.invariant_errors == 0);
    check("every verdict was checked", model.verdict_q.size() == 0);
    $display("model: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endmodule
