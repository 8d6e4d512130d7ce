  // edge operands shared by the arithmetic tests, in r1 to r8
  function automatic void load_edge_values(pg_program prog, int core);
    int regs[$];
    bit [31:0] values[$];
    values = '{32'h0, 32'h1, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h8000_0000, 32'h1234_5678, 32'hFFFF_0000, 32'(5 + core)};
    for (int r = 1; r <= 8; r++) regs.push_back(r);
    prog.load_constants(regs, values);
    prog.seal();
  endfunction

  // destinations cycle over r9 and up, so the write serial of each register is long
  int first_destination = 9;
  int next_destination = 9;

  function automatic void destinations_from(int first);
    first_destination = first;
    next_destination = first;
  endfunction

  function automatic int destination();
    int rd;
    rd = next_destination;
    next_destination = (next_destination + 1 >= NUM_REGS) ? first_destination : next_destination + 1;
    return rd;
  endfunction

  function automatic pg_program build_isa_alu(int core);
    pg_program prog;
    int imms[$];
    int specials[$];
    int wide[$];
    int compare_imms[$];
    prog = new(views[core]);
    prog.init_state();
    destinations_from(9);
    load_edge_values(prog, core);

    // register forms
    for (int fn = FN_ADD; fn <= FN_MAXU; fn++)
      for (int a = 1; a <= 8; a++) begin
        void'(prog.pack(enc_alu_rr(fn, destination(), a, a)));
        void'(prog.pack(enc_alu_rr(fn, destination(), a, (a + 2) % 8 + 1)));
        void'(prog.pack(enc_alu_rr(fn, destination(), a, (a + 4) % 8 + 1)));
      end
    for (int a = 1; a <= 8; a++) void'(prog.pack(enc_mov(destination(), a)));

    // special registers; the cycle counter is not comparable and its value is never reused
    specials = '{SR_CORE_ID, SR_TASK_ID, SR_EPC, SR_CAUSE, 5, 31, 63};
    foreach (specials[index]) void'(prog.pack(enc_mfsr(destination(), specials[index])));
    void'(prog.pack(enc_mfsr(destination(), SR_CYCLE)));

    // immediate forms
    imms = '{-512, -1, 0, 1, 255, 511};
    for (int a = 1; a <= 8; a += 1)
      foreach (imms[index]) begin
        if ((a + index) % 2 == 0) void'(prog.pack(enc_addi(destination(), a, imms[index])));
        else void'(prog.pack(enc_andi(destination(), a, imms[index])));
        void'(prog.pack(enc_ori(destination(), a, imms[(index + a) % imms.size()])));
      end
    wide = '{-32768, -1, 0, 1, 32767, 'h1234};
    foreach (wide[index]) void'(prog.pack(enc_movi(destination(), wide[index])));
    for (int a = 1; a <= 8; a++) begin
      int rd;
      rd = destination();
      void'(prog.pack(enc_mov(rd, a)));
      void'(prog.pack(enc_movhi(rd, 'hA5A5 + a)));
    end

    // compares, every condition, into every predicate
    compare_imms = '{-512, -1, 0, 1, 511, 7, -2, 100};
    for (int cond = COND_EQ; cond <= COND_GEU; cond++)
      for (int a = 1; a <= 8; a++) begin
        void'(prog.pack(enc_cmp(cond, (cond + a) % 7 + 1, a, (a + cond) % 8 + 1)));
        void'(prog.pack(enc_cmpi(cond, (cond + a + 3) % 7 + 1, a, compare_imms[a - 1])));
      end

    // predicated execution with both senses, p0 included
    void'(prog.pack(enc_cmp(COND_EQ, 1, 1, 1)));
    void'(prog.pack(enc_cmp(COND_NE, 2, 1, 1)));
    prog.seal();
    for (int p = 0; p <= 2; p++)
      for (int sense = 0; sense <= 1; sense++) begin
        void'(prog.pack(with_pred(enc_addi(destination(), 6, 10 * p + sense), p, sense)));
        void'(prog.pack(with_pred(enc_cmpi(COND_EQ, 3 + p, 6, 0), p, sense)));
      end
    prog.finish();
    return prog;
  endfunction

  task automatic test_isa_alu();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_isa_alu(core));
    boot_and_run(BOOT_FETCH, ok);
    if (ok) compare_all();
  endtask
