  localparam int VECTOR_BASE = 'h3C0;

  // an illegal bundle followed by a marker bundle; the handler resumes at the marker
  function automatic void add_illegal(pg_program prog, bundle_t bundle, string reason);
    int index;
    prog.mark(reason);
    index = prog.new_bundle();
    prog.bundles[index] = bundle;
    prog.used[index] = '1;
    void'(prog.add1(enc_addi(10, 10, 1)));
  endfunction

  function automatic bundle_t one_slot(int slot, slot_t op);
    return bundle_set(bundle_nop(), slot, op);
  endfunction

  function automatic int unit_without(pg_core_view view, int cls);
    for (int unit = 0; unit < NUM_UNITS; unit++) if (!view.capable(unit, cls)) return unit;
    return -1;
  endfunction

  function automatic pg_program build_isa_illegal(int core);
    pg_program prog;
    pg_core_view view;
    bundle_t bundle;
    int shift_unit;
    int mac_unit;
    int last;
    int handler;
    view = views[core];
    prog = new(view);
    prog.init_state();
    shift_unit = view.nth_unit_with(CLASS_SHIFT, 0);
    mac_unit = view.nth_unit_with(CLASS_MAC, 0);
    last = NUM_UNITS - 1;
    void'(prog.add2(enc_movi(1, 1), enc_movi(2, 2)));

    // unknown classes and codes; the legal operation beside each must have no effect
    add_illegal(prog, bundle_set(one_slot(0, enc_raw(6, 0, 1, 1, 1, 0)), last, enc_movi(11, 1)), "class 6");
    add_illegal(prog, one_slot(last, enc_raw(7, 3, 1, 1, 1, 0)), "class 7");
    for (int fn = 12; fn < 16; fn++)
      add_illegal(prog, bundle_set(one_slot(0, enc_movi(11, fn)), last, enc_alu_rr(fn, 3, 1, 2)), "alu function");
    add_illegal(prog, one_slot(0, enc_raw(CLASS_ALU, ALU_CMP, 6 * 8 + 1, 1, 2, 0)), "compare condition 6");
    add_illegal(prog, one_slot(last, enc_imm10(CLASS_ALU, ALU_CMPI, 7 * 8 + 2, 1, 5)), "compare condition 7");
    add_illegal(prog, one_slot(shift_unit, enc_raw(CLASS_SHIFT, SHIFT_RR, 3, 1, 2, 5)), "shift function 5");
    add_illegal(prog, one_slot(shift_unit, enc_shamt(CLASS_SHIFT, SHIFT_RI, 3, 1, 4, 15)), "shift function 15");
    for (int op = 3; op < 8; op++)
      add_illegal(prog, one_slot(shift_unit, enc_raw(CLASS_SHIFT, op, 3, 1, 2, 0)), "shift op");
    add_illegal(prog, one_slot(mac_unit, enc_raw(CLASS_MAC, 6, 3, 1, 2, 0)), "mac op 6");
    add_illegal(prog, one_slot(mac_unit, enc_raw(CLASS_MAC, 7, 3, 1, 2, 0)), "mac op 7");
    add_illegal(prog, one_slot(0, enc_raw(CLASS_CTRL, 7, 0, 0, 0, 0)), "control op 7");
    add_illegal(prog, one_slot(0, enc_loop(0, 2, 2)), "loop end below 3");

    // register fields at or above NUM_REGS
    if (NUM_REGS < 64) begin
      add_illegal(prog, one_slot(0, enc_add(40, 1, 2)), "rd above NUM_REGS");
      add_illegal(prog, one_slot(0, enc_add(3, 33, 2)), "ra above NUM_REGS");
      add_illegal(prog, one_slot(0, enc_add(3, 1, 63)), "rb above NUM_REGS");
      add_illegal(prog, one_slot(0, enc_movhi(32, 5)), "movhi rd above NUM_REGS");
      add_illegal(prog, one_slot(shift_unit, enc_shli(3, 50, 1)), "shift source above NUM_REGS");
      add_illegal(prog, one_slot(mac_unit, enc_mul(3, 1, 34, 0)), "multiply source above NUM_REGS");
      add_illegal(prog, one_slot(mac_unit, enc_accrd(45, 0, 0, 0, 0)), "read-out rd above NUM_REGS");
      add_illegal(prog, one_slot(last, enc_ldw(45, 1, 0)), "load rd above NUM_REGS");
      add_illegal(prog, one_slot(last, enc_stw(50, 1, 0)), "store data above NUM_REGS");
      add_illegal(prog, one_slot(last, enc_stw(1, 60, 0)), "store base above NUM_REGS");
      add_illegal(prog, one_slot(0, enc_jr(40)), "jump register above NUM_REGS");
      add_illegal(prog, one_slot(0, enc_loopr(0, 35, 4)), "loop count register above NUM_REGS");
      add_illegal(prog, one_slot(0, enc_call(36, 5)), "link register above NUM_REGS");
    end

    // classes in slots that cannot take them
    add_illegal(prog, one_slot(1, enc_br(5)), "branch outside slot 0");
    add_illegal(prog, one_slot(last, enc_halt()), "halt outside slot 0");
    if (NUM_UNITS > 2) add_illegal(prog, one_slot(0, enc_ldw(3, 1, 0)), "load outside the load-store slots");
    if (NUM_UNITS > 2) add_illegal(prog, one_slot(NUM_UNITS - 3, enc_stw(1, 1, 0)), "store outside the load-store slots");
    if (unit_without(view, CLASS_SHIFT) >= 0)
      add_illegal(prog, one_slot(unit_without(view, CLASS_SHIFT), enc_shli(3, 1, 1)), "shift on a unit without shifter");
    if (unit_without(view, CLASS_MAC) >= 0)
      add_illegal(prog, one_slot(unit_without(view, CLASS_MAC), enc_mul(3, 1, 2, 0)), "multiply on a unit without it");

    // duplicate destinations
    add_illegal(prog, bundle_set(one_slot(0, enc_add(3, 1, 2)), last, enc_sub(3, 2, 1)), "two alu writes");
    add_illegal(prog, bundle_set(one_slot(0, enc_movi(4, 7)), last, enc_ldw(4, 1, 0)), "alu and load write");
    add_illegal(prog, bundle_set(one_slot(0, enc_call(5, 9)), last, enc_movi(5, 3)), "call and alu write");
    add_illegal(prog, bundle_set(one_slot(0, enc_cmp(COND_EQ, 3, 1, 1)), last, enc_cmpi(COND_NE, 3, 1, 0)),
                "two compares");
    if (view.units_with(CLASS_MAC) >= 2) begin
      bundle = one_slot(view.nth_unit_with(CLASS_MAC, 0), enc_mac(1, 1, 2, 0));
      add_illegal(prog, bundle_set(bundle, view.nth_unit_with(CLASS_MAC, 1), enc_accwr(1, 2)), "two accumulator writes");
      bundle = one_slot(view.nth_unit_with(CLASS_MAC, 0), enc_mul(6, 1, 2, 0));
      add_illegal(prog, bundle_set(bundle, view.nth_unit_with(CLASS_MAC, 1), enc_accrd(6, 0, 0, 0, 0)),
                  "multiply and read-out write");
    end

    // an illegal bundle in a delay slot drops the branch; the handler resumes after it
    prog.mark("illegal in a delay slot");
    void'(prog.add1(enc_br(6)));
    add_illegal(prog, one_slot(0, enc_raw(CLASS_CTRL, 7, 0, 0, 0, 0)), "delay slot");
    void'(prog.add1(enc_movi(12, 1)));
    void'(prog.add1(enc_movi(12, 2)));
    void'(prog.add1(enc_movi(12, 3)));

    // fields that are never checked
    prog.mark("legal odd fields");
    void'(prog.add1(enc_raw(CLASS_MAC, MAC_MACZ, 6'b111101, 1, 2, 0)));
    void'(prog.add1(enc_cmp(COND_GEU, 7, 1, 2)));
    void'(prog.add1(32'h1FFF_FFFF));
    void'(prog.add1(enc_raw(CLASS_MAC, MAC_ACCRD, 13, 6'b110001, 0, 0)));
    prog.finish();

    // handler at the vector: count, note EPC and CAUSE, and resume behind the illegal bundle
    while (prog.size() < VECTOR_BASE) prog.nops(1);
    handler = prog.add2(enc_mfsr(20, SR_EPC), enc_mfsr(21, SR_CAUSE));
    void'(prog.add1(enc_addi(22, 20, 1)));
    void'(prog.add2(enc_jr(22), enc_addi(23, 23, 1)));
    prog.nops(4);
    return prog;
  endfunction

  task automatic test_isa_illegal();
    bit ok;
    check_legality = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_isa_illegal(core));
    boot_and_run(BOOT_FETCH, ok);
    for (int core = 0; core < NUM_CORES; core++)
      check(model.exception_count[core] > 20, $sformatf("model: core %0d took only %0d exceptions", core,
                                                        model.exception_count[core]));
    if (ok) compare_all();
  endtask
