module erd_tod_model
  import erd_pkg::*;
(
    input  logic                 clk,
    output logic [TOD_WIDTH-1:0] tod_ns
);

  // KNOBS
  longint unsigned step_ns = 2;  // added on every rising edge
  bit frozen;

  logic [TOD_WIDTH-1:0] pending_value;
  bit pending;

  // The new value holds from the cycle after the call, like any other driven input.
  function automatic void set(logic [TOD_WIDTH-1:0] value);
    pending_value = value;
    pending = 1'b1;
  endfunction

  function automatic void jump_back(logic [TOD_WIDTH-1:0] delta);
    set(tod_ns - delta);
  endfunction

  function automatic void set_near_wrap(logic [TOD_WIDTH-1:0] before_wrap);
    set(TOD_WIDTH'(0) - before_wrap);
  endfunction

  initial begin
    tod_ns  = TOD_WIDTH'(64'd1_000_000_000);
    pending = 1'b0;
    frozen  = 1'b0;
    forever begin
      @(posedge clk);
      if (pending) begin
        tod_ns <= pending_value;
        pending = 1'b0;
      end else if (!frozen) begin
        tod_ns <= tod_ns + step_ns;
      end
    end
  end

endmodule
