module erd_egress_skid_prop
  import erd_pkg::*;
#(
    localparam int COUNT_WIDTH = $clog2(SKID_DEPTH) + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          client_push_valid,
    input logic         [BEAT_WIDTH-1:0] client_push_data,
    input logic                          kill_ingress_cancel_valid,
    input order_beat0_t                  kill_ingress_cancel_record,
    input logic                          m_egress_tready
);

  localparam logic [COUNT_WIDTH-1:0] SKID_COUNT = COUNT_WIDTH'(SKID_DEPTH);

  logic                         client_pop;
  logic [      COUNT_WIDTH-1:0] client_free_count;
  logic                         ingress_kill_cancel_ready;
  logic                         m_egress_tvalid;
  logic [       BEAT_WIDTH-1:0] m_egress_tdata;
  logic                         m_egress_tlast;
  logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser;

  erd_egress_skid u_egress_skid (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .client_push_valid         (client_push_valid),
      .client_push_data          (client_push_data),
      .client_pop                (client_pop),
      .client_free_count         (client_free_count),
      .kill_ingress_cancel_valid (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record(kill_ingress_cancel_record),
      .ingress_kill_cancel_ready (ingress_kill_cancel_ready),
      .m_egress_tvalid           (m_egress_tvalid),
      .m_egress_tready           (m_egress_tready),
      .m_egress_tdata            (m_egress_tdata),
      .m_egress_tlast            (m_egress_tlast),
      .m_egress_tuser            (m_egress_tuser)
  );

  // RESET
  logic checking;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  ()
  );

  // Ingress takes a first beat only with room for the whole record.
  always_comb begin
    if (client_push_valid) no_overflow_m : assume (client_free_count != '0);
  end

  // A gate cancel carries only the keys of its entry.
  order_beat0_t cancel_input;

  assign cancel_input = kill_ingress_cancel_record;

  always_comb begin
    if (kill_ingress_cancel_valid) begin
      cancel_kind_m : assume (cancel_input.kind == KIND_ORDER);
      cancel_type_m : assume (cancel_input.order_type == ORDER_CANCEL);
      cancel_side_m : assume (cancel_input.side == SIDE_BUY || cancel_input.side == SIDE_SELL);
      cancel_data_m : assume (cancel_input.client_data == '0);
    end
  end

  // CLIENT RECORD NUMBERING
  // Ingress pushes every client record as two beats and numbers the records from 0 after reset.
  logic push_second_q;
  logic [SEQUENCE_WIDTH-1:0] push_sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_second_q   <= 1'b0;
      push_sequence_q <= '0;
    end else if (client_push_valid) begin
      push_second_q <= !push_second_q;
      if (push_second_q) push_sequence_q <= push_sequence_q + 1'b1;
    end
  end

  // EGRESS BEATS
  egress_user_t egress_user;
  logic egress_fire;
  logic client_fire;
  logic gate_fire;

  assign egress_user = egress_user_t'(m_egress_tuser);
  assign egress_fire = m_egress_tvalid && m_egress_tready;
  assign client_fire = egress_fire && !egress_user.gate_originated;
  assign gate_fire   = egress_fire && egress_user.gate_originated;

  // CLIENT BEATS IN THE SKID
  logic [COUNT_WIDTH-1:0] client_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) client_count_q <= '0;
    else
      client_count_q <= client_count_q + COUNT_WIDTH'(client_push_valid)
          - COUNT_WIDTH'(client_fire);
  end

  // TRACKED CLIENT BEAT
  // The token is the only client beat of its value since reset, so any other egress of that value
  // is a copy. read_slang drops the anyconst attribute, so the token is a held register with a free
  // initial value, which the solver picks like a constant.
  logic [BEAT_WIDTH-1:0] token;
  logic token_push;
  logic token_out;
  logic token_pushed_q;
  logic token_inside_q;
  logic [COUNT_WIDTH-1:0] token_ahead_q;
  logic token_last_q;
  logic [SEQUENCE_WIDTH-1:0] token_sequence_q;

  always_ff @(posedge clk) token <= token;

  assign token_push = client_push_valid && client_push_data == token;
  assign token_out  = client_fire && token_inside_q && token_ahead_q == '0;

  always_comb begin
    if (token_pushed_q) assume (!token_push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_pushed_q <= 1'b0;
      token_inside_q <= 1'b0;
      token_ahead_q  <= '0;
    end else begin
      if (token_push) begin
        token_pushed_q <= 1'b1;
        token_inside_q <= 1'b1;
        token_ahead_q  <= client_count_q - COUNT_WIDTH'(client_fire);
      end else if (token_out) begin
        token_inside_q <= 1'b0;
      end else if (client_fire && token_inside_q) begin
        token_ahead_q <= token_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (token_push) begin
      token_last_q     <= push_second_q;
      token_sequence_q <= push_sequence_q;
    end
  end

  // GATE CANCEL
  logic cancel_take;
  logic cancel_held_q;
  logic cancel_second_q;
  order_beat0_t cancel_record_q;
  logic [SEQUENCE_WIDTH-1:0] cancel_sequence_q;

  assign cancel_take = kill_ingress_cancel_valid && ingress_kill_cancel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_held_q     <= 1'b0;
      cancel_second_q   <= 1'b0;
      cancel_sequence_q <= '0;
    end else if (cancel_take) begin
      cancel_held_q <= 1'b1;
    end else if (gate_fire) begin
      cancel_second_q <= !m_egress_tlast;
      if (m_egress_tlast) begin
        cancel_held_q     <= 1'b0;
        cancel_sequence_q <= cancel_sequence_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_take) cancel_record_q <= kill_ingress_cancel_record;
  end

  // RECORDS
  logic record_open_q;
  logic record_gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open_q <= 1'b0;
      record_gate_q <= 1'b0;
    end else if (egress_fire) begin
      record_open_q <= !m_egress_tlast;
      record_gate_q <= egress_user.gate_originated;
    end
  end

  // WAITING
  // Records finished on egress while the other source had something waiting.
  logic [1:0] cancel_wait_q;
  logic [1:0] client_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_wait_q <= '0;
    end else if (!cancel_held_q || gate_fire && m_egress_tlast) begin
      cancel_wait_q <= '0;
    end else if (client_fire && m_egress_tlast && cancel_wait_q != '1) begin
      cancel_wait_q <= cancel_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_wait_q <= '0;
    end else if (client_count_q == '0 || client_fire) begin
      client_wait_q <= '0;
    end else if (gate_fire && m_egress_tlast && client_wait_q != '1) begin
      client_wait_q <= client_wait_q + 1'b1;
    end
  end

  // BACKPRESSURE
  logic egress_stalled_q;
  logic [BEAT_WIDTH-1:0] egress_data_q;
  logic egress_last_q;
  logic [EGRESS_USER_WIDTH-1:0] egress_user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) egress_stalled_q <= 1'b0;
    else egress_stalled_q <= m_egress_tvalid && !m_egress_tready;
  end

  always_ff @(posedge clk) begin
    egress_data_q <= m_egress_tdata;
    egress_last_q <= m_egress_tlast;
    egress_user_q <= m_egress_tuser;
  end

  // INDUCTION INVARIANTS
  // These tie the skid entries and the merge registers to the counts above so that k-induction
  // closes in a few steps. They reach into the block and are not requirements of it.
  localparam int INDEX_WIDTH = $clog2(SKID_DEPTH);
  localparam int POSITION_WIDTH = SEQUENCE_WIDTH + 1;  // record number and beat within it

  logic last_record_gate_q;
  logic [INDEX_WIDTH-1:0] read_index;
  logic [INDEX_WIDTH-1:0] token_index;
  logic [POSITION_WIDTH-1:0] push_position;
  logic [POSITION_WIDTH-1:0] pop_position;
  logic [POSITION_WIDTH-1:0] token_position;
  logic [SKID_DEPTH-1:0] entry_occupied;
  logic [SKID_DEPTH-1:0] entry_token;
  logic [SKID_DEPTH-1:0] entry_at_token;

  egress_user_t stalled_user;

  assign stalled_user = egress_user_t'(egress_user_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_record_gate_q <= 1'b0;
    else if (egress_fire && m_egress_tlast) last_record_gate_q <= egress_user.gate_originated;
  end

  assign read_index = u_egress_skid.u_skid.read_pointer_q[INDEX_WIDTH-1:0];
  assign token_index = read_index + token_ahead_q[INDEX_WIDTH-1:0];
  assign push_position = {push_sequence_q, push_second_q};
  assign pop_position = {u_egress_skid.client_sequence_q, u_egress_skid.client_second_q};
  assign token_position = {token_sequence_q, token_last_q};

  always_comb begin
    for (int slot = 0; slot < SKID_DEPTH; slot++) begin
      entry_occupied[slot] = {1'b0, INDEX_WIDTH'(slot) - read_index} < client_count_q;
      entry_token[slot] = u_egress_skid.u_skid.entry_q[slot] == token;
      entry_at_token[slot] = token_inside_q && INDEX_WIDTH'(slot) == token_index;
    end
  end

  always_comb begin
    if (checking) begin
      skid_count_i : assert (client_count_q <= SKID_COUNT);
      token_pushed_i : assert (!token_inside_q || token_pushed_q);
      token_entry_i :
      assert (!token_inside_q || u_egress_skid.u_skid.entry_q[token_index] == token);
      token_unique_i : assert ((entry_occupied & entry_token) == (entry_occupied & entry_at_token));
      token_position_i :
      assert (!token_inside_q || token_position == pop_position + POSITION_WIDTH'(token_ahead_q));
      client_position_i : assert (push_position == pop_position + POSITION_WIDTH'(client_count_q));
      record_client_i : assert (u_egress_skid.client_second_q == (record_open_q && !record_gate_q));

      cancel_valid_i : assert (u_egress_skid.cancel_valid_q == cancel_held_q);
      cancel_record_i : assert (!cancel_held_q || u_egress_skid.cancel_beat == cancel_record_q);
      cancel_second_i : assert (u_egress_skid.cancel_second_q == cancel_second_q);
      cancel_sequence_i : assert (u_egress_skid.cancel_sequence_q == cancel_sequence_q);
      cancel_open_i : assert (!cancel_second_q || cancel_held_q && record_open_q && record_gate_q);
      cancel_record_open_i :
      assert (!(record_open_q && record_gate_q) || cancel_held_q && cancel_second_q);

      merge_owned_i : assert (u_egress_skid.merge_owned_q == (record_open_q || egress_stalled_q));
      merge_open_i : assert (!record_open_q || u_egress_skid.merge_cancel_q == record_gate_q);
      merge_stalled_i :
      assert (!egress_stalled_q || u_egress_skid.merge_cancel_q == stalled_user.gate_originated);
      merge_last_i : assert (u_egress_skid.merge_last_cancel_q == last_record_gate_q);

      if (cancel_wait_q != '0) begin
        cancel_wait_held_i : assert (cancel_held_q && !last_record_gate_q);
        cancel_wait_open_i : assert (!record_open_q || record_gate_q);
        cancel_wait_stalled_i : assert (!egress_stalled_q || stalled_user.gate_originated);
      end
      if (client_wait_q != '0) begin
        client_wait_count_i : assert (client_count_q != '0 && last_record_gate_q);
        client_wait_open_i : assert (!record_open_q || !record_gate_q);
        client_wait_stalled_i : assert (!egress_stalled_q || !stalled_user.gate_originated);
      end
    end
  end

  // SKID COUNT
  always_comb begin
    if (checking) begin
      free_exact_a : assert (client_free_count == SKID_COUNT - client_count_q);
      pop_exact_a : assert (client_pop == client_fire);
    end
  end

  // CLIENT ORDER, LOSS AND DUPLICATION
  always_comb begin
    if (checking) begin
      token_data_a : assert (!token_out || m_egress_tdata == token);
      token_last_a : assert (!token_out || m_egress_tlast == token_last_q);
      token_sequence_a : assert (!token_out || egress_user.sequence_number == token_sequence_q);
      token_once_a : assert (!(client_fire && m_egress_tdata == token) || token_out);
      token_held_a : assert (!token_inside_q || token_ahead_q < client_count_q);
    end
  end

  // GATE CANCELS
  always_comb begin
    if (checking) begin
      cancel_ready_a : assert (ingress_kill_cancel_ready == !cancel_held_q);
      cancel_held_a : assert (!gate_fire || cancel_held_q);
      cancel_first_a :
      assert (!gate_fire || cancel_second_q || m_egress_tdata == BEAT_WIDTH'(cancel_record_q));
      cancel_first_open_a : assert (!gate_fire || cancel_second_q || !m_egress_tlast);
      cancel_second_a : assert (!gate_fire || !cancel_second_q || m_egress_tdata == '0);
      cancel_second_last_a : assert (!gate_fire || !cancel_second_q || m_egress_tlast);
      cancel_sequence_a : assert (!gate_fire || egress_user.sequence_number == cancel_sequence_q);
    end
  end

  // WHOLE RECORDS
  always_comb begin
    if (checking && record_open_q && m_egress_tvalid) begin
      record_whole_a : assert (egress_user.gate_originated == record_gate_q);
    end
  end

  // ALTERNATION
  always_comb begin
    if (checking) begin
      cancel_wait_a : assert (cancel_wait_q <= 2'd1);
      client_wait_a : assert (client_wait_q <= 2'd1);
    end
  end

  // NO IDLE CYCLE
  // A beat is offered whenever one may leave: a client beat is held, or a cancel is held and no
  // client record is half sent. With the wait bounds this counts cycles, not only records.
  always_comb begin
    if (checking && (client_count_q != '0 || cancel_held_q && !(record_open_q && !record_gate_q)))
    begin
      merge_offered_a : assert (m_egress_tvalid);
    end
  end

  // HOLD UNDER BACKPRESSURE
  always_comb begin
    if (checking && egress_stalled_q) begin
      stall_valid_a : assert (m_egress_tvalid);
      stall_data_a : assert (m_egress_tdata == egress_data_q);
      stall_last_a : assert (m_egress_tlast == egress_last_q);
      stall_user_a : assert (m_egress_tuser == egress_user_q);
    end
  end

endmodule
