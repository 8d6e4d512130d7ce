  function automatic pg_program build_isa_ctrl(int core);
    pg_program prog;
    int at;
    int call_at;
    int loop_at;
    int branch_at;
    int subroutine;
    prog = new(views[core]);
    prog.init_state();

    // taken branch: both delay slots run, the next two bundles do not
    prog.mark("taken branch");
    void'(prog.add2(enc_br(5), enc_movi(10, 1)));
    void'(prog.add1(enc_movi(11, 1)));
    void'(prog.add1(enc_movi(12, 1)));
    void'(prog.add1(enc_movi(13, 99)));
    void'(prog.add1(enc_movi(13, 98)));
    void'(prog.add1(enc_movi(14, 1)));

    // predicated branches, not taken and taken on the inverted sense
    prog.mark("predicated branches");
    void'(prog.add1(enc_cmp(COND_NE, 1, 1, 1)));
    void'(prog.add1(with_pred(enc_br(5), 1, 0)));
    void'(prog.add1(enc_movi(11, 2)));
    void'(prog.add1(enc_movi(12, 2)));
    void'(prog.add1(enc_movi(13, 2)));
    void'(prog.add1(with_pred(enc_br(4), 1, 1)));
    void'(prog.add1(enc_movi(11, 3)));
    void'(prog.add1(enc_movi(12, 3)));
    void'(prog.add1(enc_movi(13, 97)));
    void'(prog.add1(enc_movi(14, 2)));

    // backward branch closing a counted loop, delay slots run every time
    prog.mark("backward branch");
    void'(prog.add1(enc_movi(20, 3)));
    at = prog.add1(enc_addi(20, 20, -1));
    void'(prog.add1(enc_cmpi(COND_NE, 2, 20, 0)));
    branch_at = prog.size();
    void'(prog.add1(with_pred(enc_br(at - branch_at), 2, 0)));
    void'(prog.add1(enc_addi(15, 15, 1)));
    void'(prog.add1(enc_addi(16, 16, 1)));

    // branch B in the first delay slot of branch A: A, slot, slot, target of A, target of B
    prog.mark("branch in a delay slot");
    at = prog.size();
    void'(prog.add2(enc_br(10), enc_movi(21, 1)));
    void'(prog.add2(enc_br(20), enc_movi(21, 2)));
    void'(prog.add1(enc_movi(21, 3)));
    for (int step = 3; step < 10; step++) void'(prog.add1(enc_movi(21, 100 + step)));
    void'(prog.add1(enc_movi(21, 4)));
    for (int step = 11; step < 21; step++) void'(prog.add1(enc_movi(21, 100 + step)));
    void'(prog.add1(enc_movi(21, 5)));

    // call and return through the link register; the offset is patched once the routine is placed
    prog.mark("call");
    call_at = prog.add2(enc_call(25, 0), enc_movi(22, 1));
    void'(prog.add1(enc_movi(22, 2)));
    void'(prog.add1(enc_movi(22, 3)));
    void'(prog.add1(enc_movi(22, 4)));

    // jump through a computed register
    prog.mark("jump through register");
    at = prog.size();
    void'(prog.add1(enc_movi(26, at + 6)));
    void'(prog.add1(enc_jr(26)));
    void'(prog.add1(enc_movi(23, 10)));
    void'(prog.add1(enc_movi(24, 10)));
    void'(prog.add1(enc_movi(23, 96)));
    void'(prog.add1(enc_movi(24, 96)));
    void'(prog.add1(enc_movi(23, 11)));

    // nested loops, the inner one ending on the outer one's last bundle
    prog.mark("nested loops");
    loop_at = prog.add1(enc_loop(0, 3, 8));
    prog.nops(2);
    void'(prog.add1(enc_addi(5, 5, 1)));
    void'(prog.add1(enc_loop(1, 2, 4)));
    void'(prog.add1(enc_addi(7, 7, 1)));
    void'(prog.add1(enc_addi(7, 7, 2)));
    void'(prog.add1(enc_addi(6, 6, 1)));
    void'(prog.add1(enc_addi(8, 8, 1)));

    // a loop end in the first delay slot loops back, and the loop start becomes the second slot
    prog.mark("loop end in a delay slot");
    loop_at = prog.add1(enc_loop(0, 2, 5));
    prog.nops(2);
    void'(prog.add1(enc_addi(27, 27, 1)));
    void'(prog.add2(enc_br(3), enc_addi(28, 28, 1)));
    void'(prog.add1(enc_addi(29, 29, 1)));
    void'(prog.add1(enc_movi(30, 95)));
    void'(prog.add1(enc_movi(30, 1)));

    // register count, and a count of zero that runs the body once
    prog.mark("register count");
    void'(prog.add1(enc_movi(17, 3)));
    void'(prog.add1(enc_loopr(1, 17, 4)));
    prog.nops(2);
    void'(prog.add1(enc_addi(18, 18, 1)));
    void'(prog.add1(enc_addi(19, 19, 1)));
    void'(prog.add1(enc_loop(0, 0, 3)));
    prog.nops(2);
    void'(prog.add1(enc_addi(18, 18, 5)));

    // halt in a delay slot drops the pending branch; its own bundle still takes effect
    prog.mark("halt in a delay slot");
    void'(prog.add1(enc_br(4)));
    void'(prog.add2(enc_halt(), enc_addi(9, 9, 1)));
    void'(prog.add1(enc_movi(9, 94)));
    void'(prog.add1(enc_movi(9, 93)));
    void'(prog.add1(enc_movi(9, 92)));
    prog.nops(2);

    // routine of the call
    prog.mark("called routine");
    subroutine = prog.add1(enc_movi(23, 1));
    void'(prog.add1(enc_addi(23, 23, 1)));
    void'(prog.add1(enc_jr(25)));
    void'(prog.add1(enc_movi(23, 7)));
    void'(prog.add1(enc_movi(24, 1)));
    prog.nops(2);
    prog.put(call_at, 0, enc_call(25, subroutine - call_at));
    return prog;
  endfunction

  task automatic test_isa_ctrl();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_isa_ctrl(core));
    boot_and_run(BOOT_REGISTERS, ok);
    if (ok) compare_all();
  endtask
