  task automatic test_commit();
    tb_error("test not written");
  endtask
