  function automatic pg_program build_isa_shift(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int amounts[$];
    int widths[$];
    prog = new(views[core]);
    prog.init_state();
    destinations_from(22);

    // r1 to r12 operands, r13 to r21 shift amounts as registers
    values = '{32'h0, 32'h1, 32'hFFFF_FFFF, 32'h7FFF_FFFF, 32'h8000_0000, 32'h1234_5678, 32'h3FFF_FFFF,
               32'h4000_0000, 32'hC000_0000, 32'hBFFF_FFFF, 32'h0000_8001, 32'(32'hFEDC_BA98 + core),
               32'd0, 32'd1, 32'd4, 32'd15, 32'd16, 32'd31, 32'd32, 32'd33, 32'hFFFF_FFE1};
    for (int r = 1; r <= 21; r++) regs.push_back(r);
    prog.load_constants(regs, values);
    prog.seal();

    // register amounts, only the low five bits count
    for (int fn = SFN_SHL; fn <= SFN_SSHL; fn++)
      for (int a = 1; a <= 12; a++)
        for (int amount = 13; amount <= 21; amount += (a % 2) + 1)
          void'(prog.pack(enc_raw(CLASS_SHIFT, SHIFT_RR, destination(), a, amount, fn)));

    // immediate amounts
    amounts = '{0, 1, 2, 15, 16, 30, 31};
    for (int fn = SFN_SHL; fn <= SFN_SSHL; fn++)
      for (int a = 1; a <= 12; a++)
        foreach (amounts[index])
          if ((a + index) % 2 == 0 || fn == SFN_SSHL)
            void'(prog.pack(enc_shamt(CLASS_SHIFT, SHIFT_RI, destination(), a, amounts[index], fn)));

    // saturation to every width class
    widths = '{0, 1, 7, 8, 15, 16, 30, 31};
    for (int a = 1; a <= 12; a++)
      foreach (widths[index]) void'(prog.pack(enc_sat(destination(), a, widths[index])));

    // predicated shifts, one skipped
    void'(prog.pack(enc_cmp(COND_NE, 1, 1, 1)));
    prog.seal();
    void'(prog.pack(with_pred(enc_shli(destination(), 3, 4), 1, 0)));
    void'(prog.pack(with_pred(enc_sshli(destination(), 4, 4), 1, 1)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_isa_shift();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_isa_shift(core));
    boot_and_run(BOOT_FETCH, ok);
    if (ok) compare_all();
  endtask
