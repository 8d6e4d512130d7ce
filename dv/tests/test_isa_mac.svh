  // one operation alone in a new bundle, on the nth unit that can run it
  function automatic int add_on_nth(pg_program prog, slot_t op, int nth);
    int index;
    int units;
    units = prog.view.units_with(f_class(op));
    index = prog.new_bundle();
    if (prog.place(index, op, prog.view.nth_unit_with(f_class(op), nth % units)) < 0)
      $fatal(1, "no unit for %s", disasm(op));
    return index;
  endfunction

  function automatic void read_accumulator_all_ways(pg_program prog, int acc);
    int shifts[$];
    shifts = '{0, 1, 8, 15, 16, 31};
    foreach (shifts[index])
      for (int mode = 0; mode < 4; mode++) void'(prog.pack(enc_accrd(destination(), acc, shifts[index], mode[0], mode[1])));
  endfunction

  function automatic pg_program build_isa_mac(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int pairs[$];
    int loop_at;
    prog = new(views[core]);
    prog.init_state();
    destinations_from(9);
    values = '{32'h7FFF_8000, 32'hFFFF_0001, 32'h8000_7FFF, 32'h0001_FFFF, 32'(32'h1234_ABCD + core), 32'h0,
               32'h7FFF_7FFF, 32'h8000_8000};
    for (int r = 1; r <= 8; r++) regs.push_back(r);
    prog.load_constants(regs, values);
    prog.seal();

    // products, every half and sign selection
    pairs = '{1, 2, 3, 4, 5, 1, 7, 8, 8, 8, 2, 3};
    for (int fn3 = 0; fn3 < 8; fn3++)
      for (int pair = 0; pair < pairs.size(); pair += 2)
        void'(prog.pack(enc_mul(destination(), pairs[pair], pairs[pair+1], fn3)));

    // a chain into a0, one per bundle on changing units, read out right behind it
    prog.seal();
    void'(add_on_nth(prog, enc_macz(0, 7, 7, 0), 0));
    for (int step = 1; step <= 8; step++) void'(add_on_nth(prog, enc_mac(0, step % 8 + 1, 7, step % 8), step));
    void'(add_on_nth(prog, enc_accrd(destination(), 0, 0, 0, 1), 1));
    void'(add_on_nth(prog, enc_accrd(destination(), 0, 16, 1, 0), 2));
    prog.seal();
    read_accumulator_all_ways(prog, 0);

    // subtract chain into a1, preset by ACCWR
    prog.seal();
    void'(prog.pack(enc_accwr(1, 5)));
    prog.seal();
    for (int step = 0; step < 4; step++) void'(add_on_nth(prog, enc_msu(1, 8, 8 - step, step * 2 + 1), step));
    prog.seal();
    read_accumulator_all_ways(prog, 1);

    // a2 and a3 written in one bundle, a2 read in the bundle that writes it
    void'(prog.pack(enc_accwr(2, 3)));
    void'(prog.pack(enc_macz(3, 4, 4, MFN_UNSIGNED)));
    prog.seal();
    if (prog.view.units_with(CLASS_MAC) > 1) begin
      void'(prog.add2(enc_mac(2, 1, 2, MFN_UNSIGNED | MFN_HI_A), enc_accrd(destination(), 2, 4, 1, 1)));
    end else begin
      void'(prog.add1(enc_accrd(destination(), 2, 4, 1, 1)));
      void'(prog.add1(enc_mac(2, 1, 2, MFN_UNSIGNED | MFN_HI_A)));
    end
    prog.seal();
    read_accumulator_all_ways(prog, 2);

    // a3 grows past 2^40 and wraps: 1100 products near 2^30, one bundle of loop body
    void'(prog.pack(enc_accwr(3, 7)));
    prog.seal();
    loop_at = prog.add1(enc_loop(0, 1100, 3));
    prog.nops(2);
    void'(add_on_nth(prog, enc_mac(3, 7, 7, MFN_HI_A | MFN_HI_B), 0));
    prog.seal();
    read_accumulator_all_ways(prog, 3);

    // predicated multiply-accumulate, one skipped
    void'(prog.pack(enc_cmp(COND_EQ, 2, 1, 1)));
    prog.seal();
    void'(prog.pack(with_pred(enc_mac(1, 1, 1, 0), 2, 1)));
    void'(prog.pack(with_pred(enc_mul(destination(), 1, 3, 0), 2, 0)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_isa_mac();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_isa_mac(core));
    boot_and_run(BOOT_FETCH, ok);
    if (ok) compare_all();
  endtask
