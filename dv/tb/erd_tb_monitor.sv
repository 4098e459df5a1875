module erd_tb_monitor
  import erd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TOD_WIDTH-1:0] tod_ns,
    input logic                 kill_pin,

    input logic                  s_order_tvalid,
    input logic                  s_order_tready,
    input logic [BEAT_WIDTH-1:0] s_order_tdata,
    input logic                  s_order_tlast,

    input logic                  s_report_tvalid,
    input logic                  s_report_tready,
    input logic [BEAT_WIDTH-1:0] s_report_tdata,
    input logic                  s_report_tlast,

    input logic                      s_ref_tvalid,
    input logic                      s_ref_tready,
    input logic [REF_BEAT_WIDTH-1:0] s_ref_tdata,

    input logic                         m_egress_tvalid,
    input logic                         m_egress_tready,
    input logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,

    input logic                      s_axil_awvalid,
    input logic                      s_axil_awready,
    input logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic                      s_axil_wvalid,
    input logic                      s_axil_wready,
    input logic [              31:0] s_axil_wdata,
    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic [REG_ADDR_WIDTH-1:0] s_axil_araddr
);
  import erd_tb_pkg::*;

  localparam longint unsigned RESET_TAIL = 2;  // cycles after rst_n rises that still count as reset
  localparam longint unsigned ORDER_BEATS = 2;
  localparam longint unsigned SKID_BEATS = SKID_DEPTH;
  localparam longint unsigned WINDOW_CYCLES = PHASES;
  localparam longint unsigned INIT_CYCLES = INIT_ROWS;

  // RESET AND INIT TRACKING
  bit in_reset;
  longint unsigned reset_rise_cycle;
  bit seen_reset;
  longint unsigned resets;

  // ORDER FRAMING
  bit order_second_due;  // the previous cycle took a first beat
  longint unsigned order_t0;
  logic [BEAT_WIDTH-1:0] order_beat0;
  bit order_tlast0;
  logic [TOD_WIDTH-1:0] order_tod;

  // AXI4-LITE WRITE ASSEMBLY
  bit aw_held;
  bit w_held;
  logic [REG_ADDR_WIDTH-1:0] aw_addr;
  logic [31:0] w_data;

  // PACING
  longint unsigned order_window;
  longint unsigned report_window;
  longint unsigned ref_window;
  bit order_started;
  bit report_started;
  bit ref_started;
  longint unsigned skid_in_beats;
  longint unsigned skid_out_beats;
  bit kill_pin_sampled;
  bit check_order_room = 1'b1;  // tready of the order stream against the modelled skid room
  localparam int unsigned STALL_LIMIT = 2000;
  int unsigned order_wait;
  int unsigned report_wait;
  int unsigned ref_wait;

  function automatic void start_of_reset();
    model.reset_all();
    model.verdict_q.delete();
    model.egress_q.delete();
    model.audit_q.delete();
    model.audit_exact_q.delete();
    write_expect_q.delete();
    read_expect_q.delete();
    report_windows.delete();
    streams_open = 1'b0;
    order_second_due = 1'b0;
    aw_held = 1'b0;
    w_held = 1'b0;
    skid_in_beats = 0;
    skid_out_beats = 0;
    resets++;
  endfunction

  function automatic bit new_window(longint unsigned window, longint unsigned last_window,
                                    bit started);
    return !started || window != last_window;
  endfunction

  initial
    forever begin
      longint unsigned window;
      bit order_taken;
      bit report_taken;
      bit ref_taken;
      bit first_beat;
      bit second_beat;
      @(posedge clk);

      order_taken = s_order_tvalid && s_order_tready;
      report_taken = s_report_tvalid && s_report_tready;
      ref_taken = s_ref_tvalid && s_ref_tready;

      // RESET
      if (!rst_n) begin
        if (!in_reset || !seen_reset) start_of_reset();
        in_reset = 1'b1;
        seen_reset = 1'b1;
        reset_rise_cycle = cycle + 1;
      end else if (in_reset && cycle >= reset_rise_cycle + RESET_TAIL) begin
        in_reset = 1'b0;
      end

      if (seen_reset && (in_reset || !streams_open)) begin
        if (in_reset && cycle != 0 && (s_axil_awready || s_axil_wready || s_axil_arready))
          tb_error("AXI4-Lite ready high while in reset");
        if (in_reset && cycle != 0 && (s_order_tready || s_report_tready || s_ref_tready))
          tb_error("stream tready high while in reset");
        if (cycle != 0 && s_order_tready && !streams_open && !s_report_tready)
          tb_error("order stream opened alone");
      end

      // STREAM OPEN
      if (seen_reset && !in_reset && !streams_open &&
        (s_order_tready || s_report_tready || s_ref_tready)) begin
        if (!(s_order_tready && s_report_tready && s_ref_tready))
          tb_error($sformatf(
                   "streams open unevenly: order %0b report %0b ref %0b",
                   s_order_tready,
                   s_report_tready,
                   s_ref_tready
                   ));
        if (cycle < reset_rise_cycle + RESET_TAIL + INIT_CYCLES)
          tb_error($sformatf(
                   "streams open %0d cycles after reset, before init could finish",
                   cycle - reset_rise_cycle
                   ));
        streams_open = 1'b1;
        open_cycle = cycle;
        order_started = 1'b0;
        report_started = 1'b0;
        ref_started = 1'b0;
        tb_note($sformatf("streams open %0d cycles after reset release", cycle - reset_rise_cycle));
        model.streams_open(cycle);
      end

      if (!streams_open && rst_n && (order_taken || report_taken || ref_taken))
        tb_error("stream transfer before the streams opened");

      if (rst_n && !in_reset) begin
        // AXI4-LITE WRITE
        if (s_axil_awvalid && s_axil_awready) begin
          if (aw_held) tb_error("second write address taken before the first write completed");
          aw_held = 1'b1;
          aw_addr = s_axil_awaddr;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          if (w_held) tb_error("second write data taken before the first write completed");
          w_held = 1'b1;
          w_data = s_axil_wdata;
        end
        if (aw_held && w_held) begin
          axil_expect_t expect_write;
          bit [1:0] resp;
          model.axil_write(cycle, aw_addr, w_data, resp);
          expect_write.cycle = cycle;
          expect_write.addr = aw_addr;
          expect_write.data = w_data;
          expect_write.resp = resp;
          expect_write.exact = model.last_write_exact;
          expect_write.settles = model.last_write_settles;
          write_expect_q.push_back(expect_write);
          tb_debug($sformatf("axil write %03h = %08h", aw_addr, w_data));
          aw_held = 1'b0;
          w_held  = 1'b0;
        end

        // AXI4-LITE READ
        if (s_axil_arvalid && s_axil_arready) begin
          axil_expect_t expect_read;
          erd_model_pkg::read_expect_t read;
          bit [1:0] resp;
          model.axil_read(cycle, s_axil_araddr, read, resp);
          expect_read.cycle = cycle;
          expect_read.addr = s_axil_araddr;
          expect_read.data = read.data;
          expect_read.resp = resp;
          expect_read.exact = read.care == '1 && !read.after_command;
          expect_read.read = read;
          expect_read.walk_due = model.walk_due(cycle);
          read_expect_q.push_back(expect_read);
        end

        // EGRESS READY
        if (!m_egress_tready) model.egress_not_ready(cycle);

        // KILL PIN
        if (kill_pin && !kill_pin_sampled) model.kill_pin_rise(cycle);
        if (!kill_pin && kill_pin_sampled) model.kill_pin_fall(cycle);
      end
      kill_pin_sampled = kill_pin;

      if (rst_n && streams_open) begin
        window = (cycle - open_cycle) / WINDOW_CYCLES;

        // ORDER STREAM
        second_beat = order_second_due;
        first_beat = order_taken && !second_beat;
        if (second_beat) begin
          // A one-beat record ends at its first beat, so the gate takes no beat in this cycle.
          if (!s_order_tready && !order_tlast0)
            tb_error($sformatf(
                     "order tready low in the cycle after a first beat (tvalid %0b, tlast0 %0b, %0d beats in the skid buffer)",
                     s_order_tvalid,
                     order_tlast0,
                     skid_in_beats - skid_out_beats
                     ));
          model.order(order_t0, order_beat0, order_tlast0, order_taken && !order_tlast0,
                      s_order_tdata, s_order_tlast, order_tod);
          orders_seen++;
          order_second_due = 1'b0;
        end else if (new_window(window, order_window, order_started)) begin
          if (!s_order_tready && check_order_room &&
            skid_in_beats - skid_out_beats + ORDER_BEATS <= SKID_BEATS)
            tb_error($sformatf(
                     "order tready low in an idle window with %0d beats held in the skid buffer",
                     skid_in_beats - skid_out_beats
                     ));
        end else if (s_order_tready) begin
          tb_error("order tready high after the window's start");
        end
        if (first_beat) begin
          order_second_due = 1'b1;
          order_t0 = cycle;
          order_beat0 = s_order_tdata;
          order_tlast0 = s_order_tlast;
          order_tod = tod_ns;
          order_window = window;
          order_started = 1'b1;
          skid_in_beats += ORDER_BEATS;
        end
        if (s_order_tvalid && !s_order_tready) order_stall_cycles++;

        // REPORT STREAM
        if (new_window(window, report_window, report_started)) begin
          if (!s_report_tready) tb_error("report tready low in an idle window");
        end else if (s_report_tready) begin
          tb_error("report tready high after the window's start");
        end
        if (report_taken) begin
          model.report(cycle, s_report_tdata, s_report_tlast, tod_ns);
          report_windows.push_back(window);
          reports_seen++;
          report_window  = window;
          report_started = 1'b1;
        end
        if (s_report_tvalid && !s_report_tready) report_stall_cycles++;

        // REFERENCE PRICE STREAM
        if (new_window(window, ref_window, ref_started)) begin
          if (!s_ref_tready) tb_error("reference tready low in an idle window");
        end else if (s_ref_tready) begin
          tb_error("reference tready high after the window's start");
        end
        if (ref_taken) begin
          model.ref_price(cycle, s_ref_tdata, tod_ns);
          refs_seen++;
          last_reference_tod = tod_ns;
          ref_window = window;
          ref_started = 1'b1;
        end
        if (s_ref_tvalid && !s_ref_tready) ref_stall_cycles++;

        // STUCK STREAMS
        order_wait = s_order_tvalid && !s_order_tready && m_egress_tready ? order_wait + 1 : 0;
        report_wait = s_report_tvalid && !s_report_tready ? report_wait + 1 : 0;
        ref_wait = s_ref_tvalid && !s_ref_tready ? ref_wait + 1 : 0;
        if (order_wait == STALL_LIMIT) tb_error("order stream stuck with egress ready");
        if (report_wait == STALL_LIMIT) tb_error("report stream stuck");
        if (ref_wait == STALL_LIMIT) tb_error("reference stream stuck");

        // SKID OUTFLOW
        if (m_egress_tvalid && m_egress_tready && !m_egress_tuser[0]) skid_out_beats++;
      end
    end

endmodule
