task automatic test_axil_strobes();
  logic [31:0] value;
  start_gate();
  u_axil.random_strobes = 1'b1;
  u_axil.max_skew = 3;
  u_axil.response_ready_percent = 50;
  for (int unsigned count = 0; count < 40; count++) begin
    value = $urandom_range(ACCOUNTS - 1);
    reg_write(REG_KILL_ACCOUNT_INDEX, value);
    reg_read_check(REG_KILL_ACCOUNT_INDEX, value, "KILL_ACCOUNT_INDEX");
    value = $urandom;
    reg_write(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * (count % TABLE_DATA_WORDS)), value);
    reg_read_check(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * (count % TABLE_DATA_WORDS)), value,
                   "TABLE_DATA");
    reg_write(REG_REF_MAX_AGE_LO, value);
    reg_read_check(REG_REF_MAX_AGE_LO, value, "REF_MAX_AGE_LO");
  end
  u_axil.random_strobes = 1'b0;
  start_of_day(4, 4, 2);
  u_axil.random_strobes = 1'b1;
  void'(send_new(0, 0, 0, 1'b0, 64'd1, good_price(0), good_quantity(0, 1)));
  drain();
  final_checks();
endtask
