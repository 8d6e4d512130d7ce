  // cores pass data round a ring through the data TCM windows of core k and of task t,
  // each raising a flag in its successor that the successor polls. the polled value, its
  // predicate and the bundle counts depend on timing, so the write sequences of that register
  // and predicate are not comparable with the model and are left out
  function automatic pg_program build_multicore(int core);
    pg_program prog;
    int next;
    bit [31:0] next_window;
    bit [31:0] next_task_window;
    bit [31:0] own_task_window;
    next = (core + 1) % NUM_CORES;
    next_window = `PG_ADDR_DTCM_BASE + (next << `PG_WINDOW_SHIFT) + HOST_FLAG;
    next_task_window = `PG_ADDR_TASK_BASE + (next << `PG_WINDOW_SHIFT) + HOST_FLAG + 'h100;
    own_task_window = `PG_ADDR_TASK_BASE + (core << `PG_WINDOW_SHIFT) + HOST_FLAG;
    prog = new(views[core]);
    prog.init_state();
    void'(prog.add2(enc_movi(1, HOST_FLAG), enc_mfsr(5, SR_CORE_ID)));
    prog.load_constant(2, next_window);
    prog.load_constant(3, next_task_window);
    prog.load_constant(4, SCRATCH_AREA + SCRATCH_STRIDE * core);
    prog.load_constant(14, own_task_window);
    void'(prog.add2(enc_addi(6, 5, 'h111), enc_mfsr(17, SR_TASK_ID)));
    void'(prog.add2(enc_add(7, 6, 6), enc_movi(8, 1)));

    // data first, then the flag
    void'(prog.add1(enc_stw(6, 2, 4)));
    void'(prog.add1(enc_stw(7, 3, 0)));
    void'(prog.add1(enc_stw(17, 3, 4)));
    void'(prog.add1(enc_stw(8, 2, 0)));
    wait_for_flag(prog, 1, 9, 1);

    // what the predecessor left, read locally, by the own task window and from the successor
    void'(prog.add2(enc_ldw(10, 1, 4), enc_ldw(11, 1, 'h100)));
    void'(prog.add2(enc_ldw(12, 2, 4), enc_ldw(13, 14, 4)));
    void'(prog.add1(enc_ldw(18, 14, 'h104)));
    void'(prog.add2(enc_add(15, 10, 11), enc_add(16, 12, 13)));
    void'(prog.add2(enc_stw(15, 4, 0), enc_stw(16, 4, 4)));
    void'(prog.add2(enc_stw(15, 1, 'h200), enc_stw(18, 4, 8)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_multicore();
    bit ok;
    compare_counts = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_multicore(core));
      skip_regs[core][9] = 1'b1;
      skip_preds[core][1] = 1'b1;
    end
    boot_and_run(BOOT_FETCH, ok);
    for (int core = 0; core < NUM_CORES; core++)
      check(model.axi_writes[core].size() == 3, $sformatf("model: core %0d made %0d external writes, expected 3", core,
                                                          model.axi_writes[core].size()));
    if (ok) compare_all();
  endtask
