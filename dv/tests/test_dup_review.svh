  task automatic test_dup_dd1_rotation();
    fail("dup_dd1_rotation is not written yet");
  endtask

  task automatic test_dup_dd2_fir();
    fail("dup_dd2_fir is not written yet");
  endtask

  task automatic test_dup_dd3_irq_once();
    fail("dup_dd3_irq_once is not written yet");
  endtask

  task automatic test_dup_dd4_new_boot();
    fail("dup_dd4_new_boot is not written yet");
  endtask

  task automatic test_dup_dd5_clear_race();
    fail("dup_dd5_clear_race is not written yet");
  endtask

  task automatic test_dup_recovery();
    fail("dup_recovery is not written yet");
  endtask

  task automatic test_dup_holds();
    fail("dup_holds is not written yet");
  endtask

  task automatic test_dup_control();
    fail("dup_control is not written yet");
  endtask

  task automatic test_dup_reset();
    fail("dup_reset is not written yet");
  endtask
