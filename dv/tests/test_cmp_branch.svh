  // compare, then a branch on its predicate 1 to 4 bundles later, taken and not taken
  function automatic pg_program build_cmp_branch(int core);
    pg_program prog;
    int serial;
    prog = new(views[core]);
    prog.init_state();
    void'(prog.add2(enc_movi(1, 5), enc_movi(2, 6)));
    void'(prog.add2(enc_movi(3, -5), enc_movi(9, STORE_AREA)));
    prog.nops(1);

    serial = 0;
    for (int distance = 1; distance <= 4; distance++)
      for (int taken = 0; taken < 2; taken++)
        for (int sense = 0; sense < 2; sense++) begin
          int pd;
          bit condition;
          pd = 1 + serial % 7;
          condition = taken ^ sense;
          prog.mark($sformatf("distance %0d, %s, sense %0d", distance, taken ? "taken" : "not taken", sense));
          if (serial % 2 == 0) void'(prog.add1(enc_cmpi(COND_EQ, pd, 1, condition ? 5 : 6)));
          else void'(prog.add1(enc_cmp(condition ? COND_LT : COND_GE, pd, 3, 1)));
          for (int gap = 1; gap < distance; gap++) void'(prog.add1(enc_addi(10, 10, gap)));
          void'(prog.add1(with_pred(enc_br(5), pd, sense)));
          void'(prog.add1(enc_movi(11, serial)));
          void'(prog.add1(enc_movi(12, serial)));
          void'(prog.add1(enc_movi(13, 900 + serial)));
          void'(prog.add1(enc_movi(13, 950 + serial)));
          void'(prog.add1(enc_movi(14, serial)));
          serial++;
        end

    // a predicate written twice in a row: the branch follows the younger compare
    void'(prog.add1(enc_cmpi(COND_EQ, 3, 1, 5)));
    void'(prog.add1(enc_cmpi(COND_EQ, 3, 1, 6)));
    void'(prog.add1(with_pred(enc_br(5), 3, 0)));
    void'(prog.add1(enc_movi(11, 100)));
    void'(prog.add1(enc_movi(12, 100)));
    void'(prog.add1(enc_movi(13, 100)));
    void'(prog.add1(enc_movi(13, 101)));
    void'(prog.add1(enc_movi(14, 100)));

    // predicated operations of every kind right behind the compare
    void'(prog.add1(enc_cmpi(COND_NE, 4, 1, 5)));
    void'(prog.add2(with_pred(enc_addi(15, 1, 1), 4, 0), with_pred(enc_addi(16, 1, 2), 4, 1)));
    void'(prog.add1(enc_cmpi(COND_EQ, 5, 1, 5)));
    void'(prog.add2(with_pred(enc_movi(17, 1), 5, 0), with_pred(enc_stw(1, 9, 0), 5, 1)));
    void'(prog.add1(enc_cmpi(COND_NE, 6, 1, 5)));
    void'(prog.add1(with_pred(enc_halt(), 6, 0)));
    void'(prog.add1(enc_cmpi(COND_EQ, 6, 1, 5)));
    void'(prog.add1(with_pred(enc_loop(0, 3, 3), 6, 0)));
    prog.nops(2);
    void'(prog.add1(enc_addi(18, 18, 1)));
    void'(prog.add1(enc_cmpi(COND_EQ, 7, 1, 6)));
    void'(prog.add1(with_pred(enc_halt(), 7, 1)));
    void'(prog.add1(enc_movi(19, 1)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_cmp_branch();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_cmp_branch(core));
    boot_and_run(BOOT_REGISTERS, ok);
    if (ok) compare_all();
  endtask
