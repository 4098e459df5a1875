`timescale 1ns / 1ps

module erd_tb_top;
  import erd_pkg::*;
  import erd_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1ns;

  // CLOCK AND RESET
  // The first rising edge is at 2 ns and rst_n falls at 1 ns, so the asynchronous flops see a
  // real falling edge before any clock edge. The clock starts low because a random initial value
  // of 0 would otherwise make a rising edge at time 0, while rst_n is still high.
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #(2 * HALF_PERIOD) clk = 1'b1;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // GATE PORTS
  logic [TOD_WIDTH-1:0] tod_ns;
  logic kill_pin;

  logic s_order_tvalid;
  logic s_order_tready;
  logic [BEAT_WIDTH-1:0] s_order_tdata;
  logic s_order_tlast;

  logic s_report_tvalid;
  logic s_report_tready;
  logic [BEAT_WIDTH-1:0] s_report_tdata;
  logic s_report_tlast;

  logic s_ref_tvalid;
  logic s_ref_tready;
  logic [REF_BEAT_WIDTH-1:0] s_ref_tdata;
  logic s_ref_tlast;

  logic m_egress_tvalid;
  logic m_egress_tready;
  logic [BEAT_WIDTH-1:0] m_egress_tdata;
  logic m_egress_tlast;
  logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser;

  logic verdict_valid;
  logic verdict_accept;
  logic [REASON_WIDTH-1:0] verdict_reason;
  logic [SESSION_FIELD_WIDTH-1:0] verdict_session;
  logic [COID_WIDTH-1:0] verdict_client_order_id;
  logic [SEQUENCE_WIDTH-1:0] verdict_sequence;

  logic m_audit_tvalid;
  logic m_audit_tready;
  logic [BEAT_WIDTH-1:0] m_audit_tdata;
  logic m_audit_tlast;

  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [REG_ADDR_WIDTH-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // DESIGN
  erd_gate u_gate (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tod_ns                 (tod_ns),
      .kill_pin               (kill_pin),
      .s_order_tvalid         (s_order_tvalid),
      .s_order_tready         (s_order_tready),
      .s_order_tdata          (s_order_tdata),
      .s_order_tlast          (s_order_tlast),
      .s_report_tvalid        (s_report_tvalid),
      .s_report_tready        (s_report_tready),
      .s_report_tdata         (s_report_tdata),
      .s_report_tlast         (s_report_tlast),
      .s_ref_tvalid           (s_ref_tvalid),
      .s_ref_tready           (s_ref_tready),
      .s_ref_tdata            (s_ref_tdata),
      .m_egress_tvalid        (m_egress_tvalid),
      .m_egress_tready        (m_egress_tready),
      .m_egress_tdata         (m_egress_tdata),
      .m_egress_tlast         (m_egress_tlast),
      .m_egress_tuser         (m_egress_tuser),
      .verdict_valid          (verdict_valid),
      .verdict_accept         (verdict_accept),
      .verdict_reason         (verdict_reason),
      .verdict_session        (verdict_session),
      .verdict_client_order_id(verdict_client_order_id),
      .verdict_sequence       (verdict_sequence),
      .m_audit_tvalid         (m_audit_tvalid),
      .m_audit_tready         (m_audit_tready),
      .m_audit_tdata          (m_audit_tdata),
      .m_audit_tlast          (m_audit_tlast),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp)
  );

  // BUS-FUNCTIONAL MODELS
  erd_tod_model u_tod (
      .clk   (clk),
      .tod_ns(tod_ns)
  );

  erd_axis_source #(
      .WIDTH(BEAT_WIDTH)
  ) u_order_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_order_tvalid),
      .tready(s_order_tready),
      .tdata (s_order_tdata),
      .tlast (s_order_tlast)
  );

  erd_axis_source #(
      .WIDTH(BEAT_WIDTH)
  ) u_report_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_report_tvalid),
      .tready(s_report_tready),
      .tdata (s_report_tdata),
      .tlast (s_report_tlast)
  );

  // The reference stream has no tlast; the source's own is left unconnected at the gate.
  erd_axis_source #(
      .WIDTH(REF_BEAT_WIDTH)
  ) u_ref_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_ref_tvalid),
      .tready(s_ref_tready),
      .tdata (s_ref_tdata),
      .tlast (s_ref_tlast)
  );

  erd_axis_sink #(
      .WIDTH(BEAT_WIDTH)
  ) u_egress_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_egress_tvalid),
      .tready(m_egress_tready),
      .tdata (m_egress_tdata),
      .tlast (m_egress_tlast)
  );

  erd_axis_sink #(
      .WIDTH(BEAT_WIDTH)
  ) u_audit_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_audit_tvalid),
      .tready(m_audit_tready),
      .tdata (m_audit_tdata),
      .tlast (m_audit_tlast)
  );

  erd_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // MONITOR AND SCOREBOARD
  erd_tb_monitor u_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .tod_ns         (tod_ns),
      .kill_pin       (kill_pin),
      .s_order_tvalid (s_order_tvalid),
      .s_order_tready (s_order_tready),
      .s_order_tdata  (s_order_tdata),
      .s_order_tlast  (s_order_tlast),
      .s_report_tvalid(s_report_tvalid),
      .s_report_tready(s_report_tready),
      .s_report_tdata (s_report_tdata),
      .s_report_tlast (s_report_tlast),
      .s_ref_tvalid   (s_ref_tvalid),
      .s_ref_tready   (s_ref_tready),
      .s_ref_tdata    (s_ref_tdata),
      .m_egress_tvalid(m_egress_tvalid),
      .m_egress_tready(m_egress_tready),
      .m_egress_tuser (m_egress_tuser),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr)
  );

  erd_tb_scoreboard u_scoreboard (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_egress_tvalid        (m_egress_tvalid),
      .m_egress_tready        (m_egress_tready),
      .m_egress_tdata         (m_egress_tdata),
      .m_egress_tlast         (m_egress_tlast),
      .m_egress_tuser         (m_egress_tuser),
      .verdict_valid          (verdict_valid),
      .verdict_accept         (verdict_accept),
      .verdict_reason         (verdict_reason),
      .verdict_session        (verdict_session),
      .verdict_client_order_id(verdict_client_order_id),
      .verdict_sequence       (verdict_sequence),
      .m_audit_tvalid         (m_audit_tvalid),
      .m_audit_tready         (m_audit_tready),
      .m_audit_tdata          (m_audit_tdata),
      .m_audit_tlast          (m_audit_tlast),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .tod_ns                 (tod_ns)
  );

  // KILL PIN
  initial kill_pin = 1'b0;

  // TEST LIBRARY AND TESTS
  `include "erd_tb_lib.svh"
  `include "short_sell.svh"
  `include "state_read_traffic.svh"
  `include "access_bound.svh"
  `include "walker_stall.svh"
  `include "walker_order.svh"
  `include "smoke.svh"
  `include "latency_random.svh"
  `include "full_rate.svh"
  `include "skid_backpressure.svh"
  `include "framing.svh"
  `include "framing_one_beat.svh"
  `include "reset_traffic.svh"
  `include "static_checks.svh"
  `include "kill.svh"
  `include "reports.svh"
  `include "exposure.svh"
  `include "buckets.svh"
  `include "commit.svh"
  `include "audit_stall.svh"
  `include "random_full.svh"
  `include "axil_strobes.svh"
  `include "replace_down.svh"
  `include "round_lib.svh"
  `include "same_round.svh"
  `include "back_to_back.svh"
  `include "fill_replace_adjacent.svh"
  `include "round_follow.svh"
  `include "round_set_way.svh"
  `include "round_reject_keeps_report.svh"
  `include "round_fill_replace_credit.svh"
  `include "round_fill_pending_replace.svh"
  `include "pipeline_cases.svh"
  `include "round_select.svh"
  `include "max_age_readback.svh"
  `include "ref_read_traffic.svh"
  `include "staged_rows.svh"
  `include "random_mix.svh"
  `include "walk_access.svh"
  `include "walk_kill_stall.svh"
  `include "coverage_cases.svh"
  `include "kill_during_init.svh"
  `include "walk_write_remark.svh"
  `include "walk_rate.svh"
  `include "walk_client_cancel.svh"
  `include "walk_dropped_visit.svh"
  `include "walk_write_passed.svh"
  `include "refused_write_commit.svh"
  `include "walk_clear_rekill.svh"
  `include "walk_write_settle.svh"
  `include "walk_rekill_doubt.svh"
  `include "walk_clear_visits.svh"
  `include "audit_clamp.svh"
  `include "bucket_disabled.svh"
  `include "lifecycle_edges.svh"
  `include "register_map_traffic.svh"
  `include "reset_mid_access.svh"
  `include "control_skew.svh"
  `include "bucket_reasons.svh"
  `include "audit_fifo_depth.svh"
  `include "session_interleave.svh"
  `include "rule_cases.svh"
  `include "walk_sinks_stalled.svh"
  `include "reset_stalled_walk.svh"
  `include "walk_matched_egress.svh"
  `include "state_rmw_overwrite.svh"
  `include "walk_report_starved.svh"
  `include "walk_full_set_orders.svh"
  `include "audit_closed_cancel_side.svh"

  // WATCHDOG
  // A run without +TIMEOUT fails rather than taking a default bound, because a default large enough
  // for the longest test costs minutes of wall time when a short test hangs.
  longint unsigned watchdog_cycles;

  initial begin
    if (!$value$plusargs("TIMEOUT=%d", watchdog_cycles)) begin
      tb_error("no +TIMEOUT=<cycles> given");
      finish_test();
    end
    forever begin
      @(posedge clk);
      if (cycle >= watchdog_cycles) begin
        tb_error($sformatf(
                 "watchdog: test still running after %0d cycles (sources holding %0d, %0d and %0d beats, %0d verdicts due, AXI4-Lite write %0b read %0b busy)",
                 cycle,
                 u_order_source.items.size(),
                 u_report_source.items.size(),
                 u_ref_source.items.size(),
                 model.verdict_q.size(),
                 u_axil.write_busy,
                 u_axil.read_busy
                 ));
        finish_test();
      end
    end
  end

  // TEST SELECTION
  // Each test has its own process, so the simulator compiles every test as a function of its own.
  // The name check and the test processes are both made from the list in test_names.svh.
  function automatic bit selected(string name);
    string requested;
    if (!$value$plusargs("TEST=%s", requested)) requested = "smoke";
    return requested == name;
  endfunction

  string test_names[$];

  function automatic void register_tests();
    test_names.delete();
    `define ERD_TEST(name) test_names.push_back(`"name`");
    `include "test_names.svh"
    `undef ERD_TEST
  endfunction

  initial begin
    bit known;
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("VERBOSE");
    tb_note($sformatf("running test %s", test_name));
    register_tests();
    if (test_names.unique().size() != test_names.size())
      tb_error("a test name appears twice in test_names.svh");
    known = 1'b0;
    foreach (test_names[index]) if (test_names[index] == test_name) known = 1'b1;
    if (round_test_known(test_name)) known = 1'b1;
    if (coverage_test_known(test_name)) known = 1'b1;
    if (lifecycle_test_known(test_name)) known = 1'b1;
    if (rule_test_known(test_name)) known = 1'b1;
    if (!known) begin
      tb_error($sformatf("no test named %s", test_name));
      finish_test();
    end
  end

  `define ERD_TEST(name) \
  initial \
    if (selected(`"name`")) begin \
      #0; \
      test_``name(); \
      finish_test(); \
    end
  `include "test_names.svh"
  `undef ERD_TEST

  initial
    if (rule_test_selected()) begin
      #0;
      run_rule_test();
      finish_test();
    end

  initial
    if (round_test_selected()) begin
      #0;
      run_round_test();
      finish_test();
    end

  initial
    if (coverage_test_selected()) begin
      #0;
      run_coverage_test();
      finish_test();
    end

  initial
    if (lifecycle_test_selected()) begin
      #0;
      run_lifecycle_test();
      finish_test();
    end

  wire unused_ok = &{1'b0, s_ref_tlast};

endmodule
