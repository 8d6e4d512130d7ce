  // move, add, store to external memory and halt on every core, booted by the strap
  task automatic test_smoke();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      prog = new(views[core]);
      void'(prog.add2(enc_movi(1, 100 + core), enc_movi(2, -7)));
      void'(prog.add2(enc_movi(3, int'(SCRATCH_STRIDE) * core), enc_movi(5, DATA_DST)));
      void'(prog.add2(enc_movhi(3, int'(SCRATCH_AREA[31:16])), enc_add(4, 1, 2)));
      void'(prog.add2(enc_stw(4, 3, 0), enc_stw(4, 5, 16)));
      prog.finish();
      images[core].take(prog);
    end
    boot_and_run(BOOT_STRAP, ok);
    for (int core = 0; core < NUM_CORES; core++)
      check(model.axi_writes[core].size() == 1, $sformatf("model: core %0d made %0d external writes, expected 1", core,
                                                          model.axi_writes[core].size()));
    if (ok) compare_all();
  endtask
