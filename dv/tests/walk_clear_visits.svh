localparam int unsigned CLEAR_VISIT_ACCOUNT = 2;
localparam int unsigned CLEAR_VISIT_LOW_SET = 2;
localparam int unsigned CLEAR_VISIT_HIGH_SET = 9;

// Last cycle of the window of the walk's visit of `set`, for a walk started from idle by a kill
// bit that went to 1 in cycle `risen`, with no traffic and egress ready.
function automatic longint unsigned clear_visit_slot(longint unsigned risen, int unsigned set);
  longint unsigned first_end = risen + 1;
  while (phase_of(first_end) != PHASES - 1) first_end++;
  return first_end + PHASES * longint'(set);
endfunction

// Kills the account, clears it with the write accepted in cycle `clear_at` or just after, and
// walks to the end. The visit of each set marks its entry exactly when the kill bit still reads 1
// ten cycles after the visit's slot, and the model must require and allow exactly that.
task automatic clear_visit_round(string name, longint unsigned clear_offset, logic [63:0] ids[2],
                                 int unsigned sets[2], bit markable[2]);
  longint unsigned accepted;
  longint unsigned risen;
  longint unsigned cleared;
  longint unsigned slot;
  int unsigned earlier[2];
  int unsigned expected[2];
  int unsigned allowed;
  int unsigned required;
  logic [1:0] resp;

  foreach (ids[index]) earlier[index] = remark_cancels(0, ids[index]);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(CLEAR_VISIT_ACCOUNT));
  u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, accepted);
  risen = accepted + 1;
  wait_until_cycle(clear_visit_slot(risen, 0) + clear_offset);
  u_axil.write(REG_KILL_ACCOUNT, 32'd0, resp, cleared);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);

  foreach (ids[index]) begin
    slot = clear_visit_slot(risen, sets[index]);
    expected[index] = markable[index] && slot + 10 < cleared + 2 ? 1 : 0;
    if (remark_cancels(0, ids[index]) - earlier[index] != expected[index])
      tb_error($sformatf(
               "%s: set %0d visited at %0d, clear in force from %0d: %0d gate cancels, expected %0d",
               name,
               sets[index],
               slot,
               cleared + 2,
               remark_cancels(
                   0, ids[index]
               ) - earlier[index],
               expected[index]
               ));
    model.cancel_bounds(0, ids[index], allowed, required);
    if (allowed != earlier[index] + expected[index] || required != earlier[index] + expected[index])
      tb_error($sformatf(
               "%s: set %0d: the model allows %0d gate cancels and requires %0d, expected %0d",
               name,
               sets[index],
               allowed,
               required,
               earlier[index] + expected[index]
               ));
    if (model.mark_open(0, ids[index]))
      tb_error($sformatf("%s: set %0d: the model left the mark open", name, sets[index]));
  end
  tb_note($sformatf(
          "%s: kill risen at %0d, clear in force from %0d, visits of sets %0d and %0d at %0d and %0d",
          name,
          risen,
          cleared + 2,
          sets[0],
          sets[1],
          clear_visit_slot(
              risen, sets[0]
          ),
          clear_visit_slot(
              risen, sets[1]
          )
          ));
endtask

task automatic test_walk_clear_visits();
  logic [63:0] next_id = 64'd95000;
  logic [63:0] ids[2];
  int unsigned sets[2] = '{CLEAR_VISIT_LOW_SET, CLEAR_VISIT_HIGH_SET};
  bit markable[2] = '{1'b1, 1'b1};

  start_gate();
  start_of_day(8, 8, 4);
  u_egress_sink.always_ready();
  foreach (sets[index]) begin
    ids[index] = exposure_id_in_set(0, sets[index], next_id);
    next_id = ids[index] + 1;
    void'(send_new(0, CLEAR_VISIT_ACCOUNT, 1, 1'b0, ids[index], good_price(1), good_quantity(1, 1)
          ));
  end
  wait_sources_idle();
  wait_cycles(60);

  // CLEAR BETWEEN THE TWO VISITS
  // The clear is in force ten cycles after the low set's visit and before the high set's.
  clear_visit_round("clear between the visits", PHASES * CLEAR_VISIT_LOW_SET + 12, ids, sets,
                    markable);

  // CLEAR AT THE HIGH SET'S VISIT
  // The low set's entry is marked already. The write lands within a cycle or two of the edge,
  // and the expected count follows the cycle in which it was accepted.
  markable[0] = remark_cancels(0, ids[0]) == 0;
  markable[1] = remark_cancels(0, ids[1]) == 0;
  clear_visit_round("clear at the high set's visit", PHASES * CLEAR_VISIT_HIGH_SET + 7, ids, sets,
                    markable);

  drain();
  final_checks();
endtask
