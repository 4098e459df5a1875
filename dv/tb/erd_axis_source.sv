module erd_axis_source #(
    parameter int unsigned WIDTH = 256
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             tvalid,
    input  logic             tready,
    output logic [WIDTH-1:0] tdata,
    output logic             tlast
);
  import erd_tb_pkg::*;

  localparam int ANY_PHASE = -1;

  typedef struct {
    logic [WIDTH-1:0] data;
    bit last;
    int idle_before;  // cycles with tvalid low after the previous beat was taken
    int phase;  // first presented only in a cycle of this phase
    longint unsigned at_cycle;  // first presented no earlier than this cycle
    bit follow;  // glued to the previous beat, never delayed at random
    int idle_after;  // cycles with tvalid low forced after this beat
    int tag;
  } item_t;

  item_t items[$];
  item_t current;
  bit presenting;
  int idle_count;
  int required_idle;
  int next_tag = 1;
  longint unsigned taken_cycle[int];  // by tag
  longint unsigned beats_taken;
  longint unsigned last_taken_cycle;
  int idle_percent;  // random idle cycles between free-running beats

  // QUEUE ACCESS
  function automatic int push(logic [WIDTH-1:0] data, bit last, int idle_before = 0,
                              int phase = ANY_PHASE, longint unsigned at_cycle = 0,
                              bit follow = 1'b0, int idle_after = 0);
    item_t item;
    item.data = data;
    item.last = last;
    item.idle_before = idle_before;
    item.phase = phase;
    item.at_cycle = at_cycle;
    item.follow = follow;
    item.idle_after = idle_after;
    item.tag = next_tag++;
    items.push_back(item);
    return item.tag;
  endfunction

  function automatic void flush();
    items.delete();
    presenting = 1'b0;
  endfunction

  function automatic bit busy();
    return presenting || items.size() != 0;
  endfunction

  function automatic bit was_taken(int tag);
    return taken_cycle.exists(tag);
  endfunction

  task automatic wait_taken(int tag, output longint unsigned at);
    while (!taken_cycle.exists(tag)) @(posedge clk);
    at = taken_cycle[tag];
  endtask

  task automatic wait_idle();
    while (busy()) @(posedge clk);
  endtask

  function automatic bit may_present(item_t item, longint unsigned at);
    if (idle_count < item.idle_before || idle_count < required_idle) return 1'b0;
    if (at < item.at_cycle) return 1'b0;
    if (item.phase != ANY_PHASE && (!streams_open || phase_of(at) != item.phase)) return 1'b0;
    return 1'b1;
  endfunction

  // DRIVER
  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    presenting = 1'b0;
    idle_count = 0;
    beats_taken = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        flush();
        tvalid <= 1'b0;
        idle_count = 0;
        required_idle = 0;
        continue;
      end

      if (presenting && tvalid && tready && rst_n) begin
        taken_cycle[current.tag] = cycle;
        last_taken_cycle = cycle;
        beats_taken++;
        presenting = 1'b0;
        idle_count = 0;
        required_idle = current.idle_after;
      end else if (!presenting) begin
        idle_count++;
      end

      if (!presenting && items.size() != 0 && may_present(items[0], cycle + 1)) begin
        if (items[0].follow || idle_percent == 0 || $urandom_range(99) >= idle_percent) begin
          current = items.pop_front();
          presenting = 1'b1;
        end
      end

      if (presenting) begin
        tvalid <= 1'b1;
        tdata  <= current.data;
        tlast  <= current.last;
      end else begin
        tvalid <= 1'b0;
        tdata <= WIDTH'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        tlast <= 1'($urandom);
      end
    end
  end

endmodule
