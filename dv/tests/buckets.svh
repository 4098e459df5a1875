  task automatic test_buckets();
    tb_error("test not written");
  endtask
