  // fault-free boot time, from the register and counted by the testbench from reset release
  // to the first issue of the last core
  task automatic test_boot_cycles();
    bit ok;
    bit [31:0] boot_cycles;
    longint last_issue;
    longint counted;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      prog = new(views[core]);
      void'(prog.add2(enc_movi(1, core), enc_movi(2, 'h100)));
      void'(prog.add1(enc_stw(1, 2, 0)));
      prog.finish();
      images[core].take(prog);
      fill_data(images[core], 256, 32'h7000 + core);
      images[core].req[3] = 1'b1;
    end
    boot_and_run(BOOT_STRAP, ok);
    if (!ok) return;
    reg_read(`PG_REG_BOOT_CYCLES, boot_cycles);
    last_issue = -1;
    for (int core = 0; core < NUM_CORES; core++) begin
      check(observed_first_issue[core] >= 0, $sformatf("core %0d never issued a bundle", core));
      if (observed_first_issue[core] > last_issue) last_issue = observed_first_issue[core];
    end
    counted = last_issue - longint'(release_cycle);
    $display("boot cycles: BOOT_CYCLES %0d, testbench %0d from reset release to the last core's first issue, %0d cores, %0d units",
             boot_cycles, counted, NUM_CORES, NUM_UNITS);
    check(boot_cycles > 0 && counted >= longint'(boot_cycles) && counted <= longint'(boot_cycles) + 16,
          $sformatf("BOOT_CYCLES %0d and the testbench count %0d differ by more than the pipeline fill", boot_cycles,
                    counted));
    compare_all();
  endtask
