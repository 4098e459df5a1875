  task automatic test_random_full();
    tb_error("test not written");
  endtask
