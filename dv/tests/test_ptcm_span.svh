  // a program that fills the program TCM, so that fetch reads every bundle address once
  task automatic test_ptcm_span();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      prog = new(views[core]);
      prog.init_state();

      // every bundle adds a value of its own, so a bundle fetched from the wrong word changes the sums
      while (prog.size() < `PG_PTCM_DEPTH - 3) begin
        int index;
        int rd;
        index = prog.size();
        rd = 1 + index % 8;
        void'(prog.add1(enc_addi(rd, rd, (37 * index + core) % 1023 - 511)));
      end
      prog.finish();
      images[core].take(prog);
    end
    // a fetch from the wrong word can loop forever, so the wait is cut well short of the default
    boot_and_run(BOOT_STRAP, ok, 100000);
    if (ok) compare_all();
  endtask
