// Per-way state and chosen rows of one open-order set for one event, before its round.
module erd_order_reduce
  import erd_pkg::*;
(
    // EVENT
    input logic [SESSION_FIELD_WIDTH-1:0] session,
    input logic [COID_WIDTH-1:0] client_order_id,
    input logic [ACCOUNT_FIELD_WIDTH-1:0] account,
    input logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument,
    input logic visit,
    input logic access,
    input logic [WAY_WIDTH-1:0] access_way,

    // SET, array rows with the history merged in
    input order_entry_t [WAYS-1:0] rows,

    // Ways the round before may still write, left out of the visit choice
    input logic [WAYS-1:0] excluded,

    // KILL
    input logic                kill_global,
    input logic [SESSIONS-1:0] kill_session,
    input logic [ACCOUNTS-1:0] kill_account,

    output way_bits_t                    bits,
    output order_entry_t                 first_entry,
    output logic         [WAY_WIDTH-1:0] first_way,
    output order_entry_t                 second_entry,
    output logic         [WAY_WIDTH-1:0] second_way
);

  logic session_in_range;

  assign session_in_range = session < SESSION_FIELD_WIDTH'(SESSIONS);

  // WAY STATE
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic killed;
      killed = kill_global || kill_session[rows[way].session]
          || (rows[way].account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
              && kill_account[rows[way].account[ACCOUNT_INDEX_WIDTH-1:0]]);
      bits.valid[way] = rows[way].valid;
      bits.match[way] = rows[way].valid && session_in_range
          && rows[way].session == session[SESSION_INDEX_WIDTH-1:0]
          && rows[way].client_order_id == client_order_id;
      bits.place[way] = rows[way].account == account && rows[way].instrument == instrument;
      bits.markable[way] = rows[way].valid && !rows[way].cancel_requested
          && !rows[way].cancel_pending && killed;
    end
  end

  // CHOSEN WAYS
  // A key event takes its match, an access its named way, and a visit the two lowest markable ways
  // that the round before cannot overwrite.
  logic [WAYS-1:0] candidates;
  logic [WAYS-1:0] second_candidates;

  always_comb begin
    if (visit) candidates = bits.markable & ~excluded;
    else if (access) candidates = WAYS'(1) << access_way;
    else candidates = bits.match;

    first_way = lowest_way(candidates);
    second_candidates = candidates & ~(WAYS'(1) << first_way);
    second_way = lowest_way(second_candidates);
  end

  assign first_entry  = rows[first_way];
  assign second_entry = rows[second_way];

endmodule
