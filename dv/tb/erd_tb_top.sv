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
  `include "audit_clamp.svh"
  `include "bucket_disabled.svh"
  `include "lifecycle_edges.svh"
  `include "register_map_traffic.svh"
  `include "reset_mid_access.svh"
  `include "control_skew.svh"
  `include "bucket_reasons.svh"
  `include "audit_fifo_depth.svh"
  `include "session_interleave.svh"
  `include "walk_sinks_stalled.svh"
  `include "reset_stalled_walk.svh"
  `include "walk_matched_egress.svh"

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

  localparam string test_names[48] = '{
      "short_sell",
      "state_read_traffic",
      "access_bound",
      "walker_stall",
      "walker_order",
      "replace_down",
      "smoke",
      "latency_random",
      "full_rate",
      "skid_backpressure",
      "framing",
      "framing_one_beat",
      "reset_traffic",
      "static_checks",
      "kill",
      "reports",
      "exposure",
      "buckets",
      "commit",
      "audit_stall",
      "random_full",
      "axil_strobes",
      "max_age_readback",
      "ref_read_traffic",
      "staged_rows",
      "random_mix",
      "walk_access",
      "walk_kill_stall",
      "kill_during_init",
      "walk_write_remark",
      "walk_rate",
      "walk_client_cancel",
      "walk_dropped_visit",
      "walk_write_passed",
      "refused_write_commit",
      "walk_clear_rekill",
      "walk_write_settle",
      "audit_clamp",
      "bucket_disabled",
      "register_map_traffic",
      "reset_mid_access",
      "control_skew",
      "bucket_reasons",
      "audit_fifo_depth",
      "session_interleave",
      "walk_sinks_stalled",
      "reset_stalled_walk",
      "walk_matched_egress"
  };

  // TEST SELECTION
  // Each test has its own process, so the simulator compiles every test as a function of its own.
  function automatic bit selected(string name);
    string requested;
    if (!$value$plusargs("TEST=%s", requested)) requested = "smoke";
    return requested == name;
  endfunction

  initial begin
    bit known;
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("VERBOSE");
    tb_note($sformatf("running test %s", test_name));
    known = 1'b0;
    foreach (test_names[index]) if (test_names[index] == test_name) known = 1'b1;
    if (round_test_known(test_name)) known = 1'b1;
    if (coverage_test_known(test_name)) known = 1'b1;
    if (lifecycle_test_known(test_name)) known = 1'b1;
    if (!known) begin
      tb_error($sformatf("no test named %s", test_name));
      finish_test();
    end
  end

  initial
    if (selected("smoke")) begin
      #0;
      test_smoke();
      finish_test();
    end

  initial
    if (selected("latency_random")) begin
      #0;
      test_latency_random();
      finish_test();
    end

  initial
    if (selected("full_rate")) begin
      #0;
      test_full_rate();
      finish_test();
    end

  initial
    if (selected("skid_backpressure")) begin
      #0;
      test_skid_backpressure();
      finish_test();
    end

  initial
    if (selected("framing")) begin
      #0;
      test_framing();
      finish_test();
    end

  initial
    if (selected("framing_one_beat")) begin
      #0;
      test_framing_one_beat();
      finish_test();
    end

  initial
    if (selected("reset_traffic")) begin
      #0;
      test_reset_traffic();
      finish_test();
    end

  initial
    if (selected("static_checks")) begin
      #0;
      test_static_checks();
      finish_test();
    end

  initial
    if (selected("kill")) begin
      #0;
      test_kill();
      finish_test();
    end

  initial
    if (selected("reports")) begin
      #0;
      test_reports();
      finish_test();
    end

  initial
    if (selected("replace_down")) begin
      #0;
      test_replace_down();
      finish_test();
    end

  initial
    if (selected("short_sell")) begin
      #0;
      test_short_sell();
      finish_test();
    end

  initial
    if (selected("state_read_traffic")) begin
      #0;
      test_state_read_traffic();
      finish_test();
    end

  initial
    if (selected("access_bound")) begin
      #0;
      test_access_bound();
      finish_test();
    end

  initial
    if (selected("walker_stall")) begin
      #0;
      test_walker_stall();
      finish_test();
    end

  initial
    if (selected("walker_order")) begin
      #0;
      test_walker_order();
      finish_test();
    end

  initial
    if (selected("exposure")) begin
      #0;
      test_exposure();
      finish_test();
    end

  initial
    if (selected("buckets")) begin
      #0;
      test_buckets();
      finish_test();
    end

  initial
    if (selected("commit")) begin
      #0;
      test_commit();
      finish_test();
    end

  initial
    if (selected("audit_stall")) begin
      #0;
      test_audit_stall();
      finish_test();
    end

  initial
    if (selected("random_full")) begin
      #0;
      test_random_full();
      finish_test();
    end

  initial
    if (selected("axil_strobes")) begin
      #0;
      test_axil_strobes();
      finish_test();
    end

  initial
    if (round_test_selected()) begin
      #0;
      run_round_test();
      finish_test();
    end

  initial
    if (selected("max_age_readback")) begin
      #0;
      test_max_age_readback();
      finish_test();
    end

  initial
    if (selected("ref_read_traffic")) begin
      #0;
      test_ref_read_traffic();
      finish_test();
    end

  initial
    if (selected("staged_rows")) begin
      #0;
      test_staged_rows();
      finish_test();
    end

  initial
    if (selected("walk_access")) begin
      #0;
      test_walk_access();
      finish_test();
    end

  initial
    if (selected("random_mix")) begin
      #0;
      test_random_mix();
      finish_test();
    end

  initial
    if (selected("walk_kill_stall")) begin
      #0;
      test_walk_kill_stall();
      finish_test();
    end

  initial
    if (coverage_test_selected()) begin
      #0;
      run_coverage_test();
      finish_test();
    end

  initial
    if (selected("kill_during_init")) begin
      #0;
      test_kill_during_init();
      finish_test();
    end

  initial
    if (selected("walk_write_remark")) begin
      #0;
      test_walk_write_remark();
      finish_test();
    end

  initial
    if (selected("walk_rate")) begin
      #0;
      test_walk_rate();
      finish_test();
    end

  initial
    if (selected("walk_client_cancel")) begin
      #0;
      test_walk_client_cancel();
      finish_test();
    end

  initial
    if (selected("walk_dropped_visit")) begin
      #0;
      test_walk_dropped_visit();
      finish_test();
    end

  initial
    if (selected("walk_write_passed")) begin
      #0;
      test_walk_write_passed();
      finish_test();
    end

  initial
    if (selected("refused_write_commit")) begin
      #0;
      test_refused_write_commit();
      finish_test();
    end

  initial
    if (selected("walk_clear_rekill")) begin
      #0;
      test_walk_clear_rekill();
      finish_test();
    end

  initial
    if (selected("walk_write_settle")) begin
      #0;
      test_walk_write_settle();
      finish_test();
    end

  initial
    if (selected("audit_clamp")) begin
      #0;
      test_audit_clamp();
      finish_test();
    end

  initial
    if (selected("bucket_disabled")) begin
      #0;
      test_bucket_disabled();
      finish_test();
    end

  initial
    if (lifecycle_test_selected()) begin
      #0;
      run_lifecycle_test();
      finish_test();
    end

  initial
    if (selected("bucket_reasons")) begin
      #0;
      test_bucket_reasons();
      finish_test();
    end

  initial
    if (selected("register_map_traffic")) begin
      #0;
      test_register_map_traffic();
      finish_test();
    end

  initial
    if (selected("audit_fifo_depth")) begin
      #0;
      test_audit_fifo_depth();
      finish_test();
    end

  initial
    if (selected("reset_mid_access")) begin
      #0;
      test_reset_mid_access();
      finish_test();
    end

  initial
    if (selected("control_skew")) begin
      #0;
      test_control_skew();
      finish_test();
    end

  initial
    if (selected("session_interleave")) begin
      #0;
      test_session_interleave();
      finish_test();
    end

  initial
    if (selected("walk_sinks_stalled")) begin
      #0;
      test_walk_sinks_stalled();
      finish_test();
    end

  initial
    if (selected("reset_stalled_walk")) begin
      #0;
      test_reset_stalled_walk();
      finish_test();
    end

  initial
    if (selected("walk_matched_egress")) begin
      #0;
      test_walk_matched_egress();
      finish_test();
    end

  wire unused_ok = &{1'b0, s_ref_tlast};

endmodule
