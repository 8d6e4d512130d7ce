  task automatic test_dup_zero_cycles();
    fail("dup_zero_cycles is not written yet");
  endtask

  task automatic test_dup_random();
    fail("dup_random is not written yet");
  endtask

  task automatic test_dup_fault_random();
    fail("dup_fault_random is not written yet");
  endtask

  task automatic test_dup_field_operator();
    fail("dup_field_operator is not written yet");
  endtask

  task automatic test_dup_field_paths();
    fail("dup_field_paths is not written yet");
  endtask

  task automatic test_dup_halt_bound();
    fail("dup_halt_bound is not written yet");
  endtask
