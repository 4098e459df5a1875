localparam int unsigned RMW_SESSION = 0;
localparam int unsigned RMW_ACCOUNT = 2;
localparam int unsigned RMW_INSTRUMENT = 1;
localparam int unsigned RMW_OTHER_ACCOUNT = 7;  // named only by unknown reports
localparam int unsigned RMW_LOTS = 6;
localparam int unsigned RMW_QUIET = 60;  // cycles after the last report before a checked READ

logic [63:0] rmw_id;
int unsigned rmw_set;
int unsigned rmw_way;
int unsigned rmw_position_set;
int unsigned rmw_fills;

function automatic logic [31:0] rmw_lots(int unsigned lots);
  return good_quantity(RMW_INSTRUMENT, lots);
endfunction

task automatic rmw_read_entry(string name, output image_t image);
  logic [1:0] resp;
  table_read(TABLE_OPEN_ORDER, rmw_set, image, resp, rmw_way);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: READ of the entry refused", name));
endtask

task automatic rmw_expect_entry(string name, image_t image, logic [31:0] leaves, bit acknowledged);
  order_entry_t entry;
  entry = image[ORDER_ENTRY_WIDTH-1:0];
  if (!entry.valid || entry.client_order_id !== rmw_id || entry.live.leaves !== leaves ||
      entry.acknowledged !== acknowledged)
    tb_error($sformatf(
             "%s: entry valid %0b id %0h leaves %0d acknowledged %0b, expected leaves %0d acknowledged %0b",
             name,
             entry.valid,
             entry.client_order_id,
             entry.live.leaves,
             entry.acknowledged,
             leaves,
             acknowledged
             ));
endtask

// The position keeps every fill, whatever the WRITEs of the entry put back.
task automatic rmw_expect_position(string name);
  image_t image;
  position_entry_t position;
  logic [1:0] resp;
  table_read(TABLE_POSITION, rmw_position_set, image, resp);
  position = image[POSITION_ENTRY_WIDTH-1:0];
  if (resp !== RESP_OKAY || !position.valid || position.account !== 16'(RMW_ACCOUNT) ||
      position.instrument !== 16'(RMW_INSTRUMENT) || position.net !== 48'(rmw_lots(
          rmw_fills
      )))
    tb_error($sformatf(
             "%s: position valid %0b account %0d instrument %0d net %0d, expected net %0d",
             name,
             position.valid,
             position.account,
             position.instrument,
             $signed(
                 position.net
             ),
             rmw_lots(
                 rmw_fills
             )
             ));
endtask

function automatic bit rmw_listed(int unsigned windows[$], int unsigned window);
  foreach (windows[index]) if (windows[index] == window) return 1'b1;
  return 1'b0;
endfunction

// Issues a command on the entry. Window w counts from the first window whose phase-0 cycle
// follows the acceptance, a fill of one lot goes in window `fill_window` (0 for none) and an
// unknown report in every window of `busy`, each at a random phase. Returns the number of the
// first window with no report, whose slot the command must take.
task automatic rmw_command(string name, table_command_e command, int unsigned fill_window,
                           int unsigned busy[$], output int unsigned slot_window);
  longint unsigned accepted;
  longint unsigned first;
  longint unsigned due[int];
  longint unsigned at;
  bit taken_window[int unsigned];
  logic [1:0] resp;

  table_address(TABLE_OPEN_ORDER, rmw_set, rmw_way);
  fork
    table_command(command, resp);
    begin
      access_watch_accept(accepted);
      first = accepted + 1;
      while (phase_of(first) != 0) first++;
      for (int unsigned window = 1; window <= ACCESS_WAIT_WINDOWS; window++) begin
        at = first + longint'(PHASES * (window - 1) + $urandom_range(PHASES - 1));
        // A beat pushed now is presented two cycles after the acceptance at the earliest.
        if (at < accepted + 2) at = accepted + 2;
        if (window == fill_window) begin
          due[send_fill(
              RMW_SESSION,
              RMW_ACCOUNT,
              RMW_INSTRUMENT,
              rmw_id,
              good_price(
                  RMW_INSTRUMENT
              ),
              rmw_lots(
                  1
              ),
              1'b0,
              ORDER_NEW,
              ANY_PHASE,
              at
          )] = at;
          taken_window[window] = 1'b1;
        end else if (rmw_listed(busy, window)) begin
          due[send_answer(
              REPORT_ACK,
              ORDER_NEW,
              RMW_SESSION,
              RMW_OTHER_ACCOUNT,
              RMW_INSTRUMENT,
              64'hdead_0000+64'(at),
              0,
              0,
              ANY_PHASE,
              at
          )] = at;
          taken_window[window] = 1'b1;
        end
      end
    end
  join
  u_report_source.wait_idle();

  foreach (due[tag])
    if (u_report_source.taken_cycle[tag] != due[tag])
      tb_error(
          $sformatf(
          "%s: report due at %0d taken at %0d", name, due[tag], u_report_source.taken_cycle[tag]));
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: response %0d", name, resp));
  if (fill_window != 0) rmw_fills++;
  slot_window = 1;
  while (taken_window.exists(slot_window)) slot_window++;
  tb_note($sformatf(
          "%s: accepted at %0d, slot in window %0d from %0d%s",
          name,
          accepted,
          slot_window,
          first + longint'(PHASES * (slot_window - 1)),
          fill_window != 0 ? $sformatf(
              ", fill in window %0d", fill_window
          ) : ""
          ));
endtask

task automatic rmw_write(string name, image_t image, int unsigned fill_window,
                         int unsigned busy[$]);
  int unsigned slot_window;
  table_fill(image, ORDER_ENTRY_WIDTH);
  rmw_command(name, COMMAND_WRITE, fill_window, busy, slot_window);
  wait_cycles(RMW_QUIET);
endtask

task automatic test_state_rmw_overwrite();
  image_t old_image;
  image_t image;
  order_entry_t held;
  logic [63:0] next_id = 64'd90000;
  int unsigned slot_window;

  start_gate();
  start_of_day(8, 8, 4);
  rmw_fills = 0;
  rmw_position_set = erd_model_pkg::position_set_of(16'(RMW_ACCOUNT), 16'(RMW_INSTRUMENT));
  rmw_id = exposure_id_in_set(RMW_SESSION, 5, next_id);
  void'(send_new(
      RMW_SESSION,
      RMW_ACCOUNT,
      RMW_INSTRUMENT,
      1'b0,
      rmw_id,
      good_price(
          RMW_INSTRUMENT
      ),
      rmw_lots(
          RMW_LOTS)
  ));
  wait_sources_idle();
  wait_cycles(RMW_QUIET);
  if (!model.order_place(8'(RMW_SESSION), rmw_id, rmw_set, rmw_way))
    tb_error("the order under test was not accepted");
  set_enable(1'b0);

  // REPORTS BETWEEN THE READ AND THE WRITE
  // The ack and the fill apply to the entry, and the WRITE of the image read before them takes
  // both back, the acknowledged flag included.
  rmw_read_entry("READ before the reports", old_image);
  rmw_expect_entry("READ before the reports", old_image, rmw_lots(RMW_LOTS), 1'b0);
  void'(send_answer(REPORT_ACK, ORDER_NEW, RMW_SESSION, RMW_ACCOUNT, RMW_INSTRUMENT, rmw_id));
  void'(send_fill(
      RMW_SESSION, RMW_ACCOUNT, RMW_INSTRUMENT, rmw_id, good_price(RMW_INSTRUMENT), rmw_lots(1)
  ));
  rmw_fills++;
  wait_sources_idle();
  wait_cycles(RMW_QUIET);
  rmw_read_entry("READ after the reports", image);
  rmw_expect_entry("READ after the reports", image, rmw_lots(RMW_LOTS - 1), 1'b1);
  rmw_write("WRITE of the old image", old_image, 0, '{});
  rmw_read_entry("READ after the WRITE", image);
  if (image[ORDER_ENTRY_WIDTH-1:0] !== old_image[ORDER_ENTRY_WIDTH-1:0])
    tb_error($sformatf(
             "READ after the WRITE returned %0h, written %0h",
             image[ORDER_ENTRY_WIDTH-1:0],
             old_image[ORDER_ENTRY_WIDTH-1:0]
             ));
  rmw_expect_position("position after the first WRITE");

  // A FILL THAT HOLDS THE WRITE BACK
  // The fill takes the first window after the WRITE's acceptance, so it is placed ahead of the
  // WRITE, in the window before its slot or two windows before it.
  rmw_write("WRITE behind a fill, second window idle", old_image, 1, '{});
  rmw_read_entry("READ after the fill in the window before the slot", image);
  rmw_expect_entry("READ after the fill in the window before the slot", image, rmw_lots(RMW_LOTS),
                   1'b0);
  rmw_write("WRITE behind a fill and an unknown report", old_image, 1, '{2});
  rmw_read_entry("READ after the fill two windows before the slot", image);
  rmw_expect_entry("READ after the fill two windows before the slot", image, rmw_lots(RMW_LOTS),
                   1'b0);
  rmw_expect_position("position after fills ahead of WRITEs");

  // A FILL AFTER THE WRITE'S SLOT
  rmw_write("WRITE in the first window, fill in the second", old_image, 2, '{});
  rmw_read_entry("READ after the fill behind the WRITE", image);
  rmw_expect_entry("READ after the fill behind the WRITE", image, rmw_lots(RMW_LOTS - 1), 1'b0);

  // A FILL THAT HOLDS A READ BACK
  // The READ is placed after the fill, so its image holds it.
  rmw_command("READ behind a fill", COMMAND_READ, 1, '{}, slot_window);
  access_read_data(TABLE_OPEN_ORDER, image);
  rmw_expect_entry("READ behind a fill", image, rmw_lots(RMW_LOTS - 2), 1'b0);
  if (!model.get_order(
          8'(RMW_SESSION), rmw_id, held
      ) || image[ORDER_ENTRY_WIDTH-1:0] !== ORDER_ENTRY_WIDTH'(held))
    tb_error(
        $sformatf(
        "READ behind a fill returned %0h, the model holds %0h", image[ORDER_ENTRY_WIDTH-1:0], held
        ));
  wait_cycles(RMW_QUIET);
  rmw_expect_position("position after every fill");

  // AN ORDER ON THE WRITTEN ROW
  // The replace is checked and reserved against the live leaves that the WRITEs and the later
  // fills left, as the model and its audit record give them.
  set_enable(1'b1);
  void'(send_replace(
      RMW_SESSION,
      RMW_ACCOUNT,
      RMW_INSTRUMENT,
      1'b0,
      rmw_id,
      good_price(
          RMW_INSTRUMENT
      ),
      rmw_lots(
          RMW_LOTS)
  ));
  drain(RMW_QUIET);
  rmw_read_entry("READ after the replace", image);
  held = image[ORDER_ENTRY_WIDTH-1:0];
  if (!held.replace_pending || held.requested.leaves !== rmw_lots(
          RMW_LOTS
      ) || held.live.leaves !== rmw_lots(
          RMW_LOTS - 2
      ))
    tb_error($sformatf(
             "READ after the replace: replace pending %0b, requested leaves %0d, live leaves %0d",
             held.replace_pending,
             held.requested.leaves,
             held.live.leaves
             ));

  drain(100);
  final_checks();
endtask
