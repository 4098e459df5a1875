  task automatic test_audit_stall();
    tb_error("test not written");
  endtask
