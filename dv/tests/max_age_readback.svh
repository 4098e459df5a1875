task automatic max_age_write_check(logic [63:0] age);
  set_max_age(age);
  reg_read_check(REG_REF_MAX_AGE_HI, age[63:32], "REF_MAX_AGE_HI");
  reg_read_check(REG_REF_MAX_AGE_LO, age[31:0], "REF_MAX_AGE_LO");
endtask

task automatic test_max_age_readback();
  logic [63:0] age;
  start_gate();
  start_of_day(2, 2, 1);

  // WALKING ONES AND ZEROS
  for (int unsigned bit_index = 0; bit_index < 64; bit_index += 3) begin
    max_age_write_check(64'd1 << bit_index);
    max_age_write_check(~(64'd1 << bit_index));
  end

  // RANDOM VALUES AND STROBES
  u_axil.random_strobes = 1'b1;
  u_axil.max_skew = 3;
  u_axil.response_ready_percent = 50;
  for (int unsigned count = 0; count < 24; count++) max_age_write_check({$urandom, $urandom});
  u_axil.random_strobes = 1'b0;

  // HIGH WORD ALONE
  age = {$urandom, $urandom};
  max_age_write_check(age);
  reg_write(REG_REF_MAX_AGE_HI, ~age[63:32]);
  reg_read_check(REG_REF_MAX_AGE_HI, ~age[63:32], "REF_MAX_AGE_HI");
  reg_read_check(REG_REF_MAX_AGE_LO, age[31:0], "REF_MAX_AGE_LO");

  // ACROSS A COMMIT
  max_age_write_check(64'h7fff_ffff_0000_0000 | 64'($urandom));
  set_enable(1'b0);
  commit_and_drain();
  set_enable(1'b1);
  reg_read(REG_REF_MAX_AGE_HI, age[63:32]);
  reg_read(REG_REF_MAX_AGE_LO, age[31:0]);
  if (age[63:48] != 16'h7fff) tb_error($sformatf("REF_MAX_AGE read %016h after the commit", age));
  void'(send_new(0, 0, 0, 1'b0, 64'd1, good_price(0), good_quantity(0, 1)));
  void'(send_new(0, 1, 1, 1'b1, 64'd2, good_price(1), good_quantity(1, 1)));
  drain();
  final_checks();
endtask
