  // Boot repair cases that force nets of the rebinding engine (dut.g_core[k].u_engine): a guard
  // declined by a failed known-answer check (check_pass), and a master whose engine stops in
  // the middle of a step (step_enable).
  for (genvar core = 0; core < `PG_MAX_CORES; core++) begin : g_engine_force
    if (core < NUM_CORES) begin : g_present
      task automatic decline();
        force dut.g_core[core].u_engine.check_pass = 1'b0;
      endtask

      task automatic stall();
        force dut.g_core[core].u_engine.step_enable = 1'b0;
      endtask

      task automatic free();
        release dut.g_core[core].u_engine.check_pass;
        release dut.g_core[core].u_engine.step_enable;
      endtask
    end else begin : g_present
      task automatic decline();
      endtask

      task automatic stall();
      endtask

      task automatic free();
      endtask
    end
  end

  task automatic engine_force(int core, int what);
    case (core)
      0: if (what == 0) g_engine_force[0].g_present.decline(); else if (what == 1) g_engine_force[0].g_present.stall(); else g_engine_force[0].g_present.free();
      1: if (what == 0) g_engine_force[1].g_present.decline(); else if (what == 1) g_engine_force[1].g_present.stall(); else g_engine_force[1].g_present.free();
      2: if (what == 0) g_engine_force[2].g_present.decline(); else if (what == 1) g_engine_force[2].g_present.stall(); else g_engine_force[2].g_present.free();
      3: if (what == 0) g_engine_force[3].g_present.decline(); else if (what == 1) g_engine_force[3].g_present.stall(); else g_engine_force[3].g_present.free();
      4: if (what == 0) g_engine_force[4].g_present.decline(); else if (what == 1) g_engine_force[4].g_present.stall(); else g_engine_force[4].g_present.free();
      5: if (what == 0) g_engine_force[5].g_present.decline(); else if (what == 1) g_engine_force[5].g_present.stall(); else g_engine_force[5].g_present.free();
      6: if (what == 0) g_engine_force[6].g_present.decline(); else if (what == 1) g_engine_force[6].g_present.stall(); else g_engine_force[6].g_present.free();
      default: if (what == 0) g_engine_force[7].g_present.decline(); else if (what == 1) g_engine_force[7].g_present.stall(); else g_engine_force[7].g_present.free();
    endcase
  endtask

  task automatic engine_release_all();
    for (int core = 0; core < NUM_CORES; core++) engine_force(core, 2);
  endtask

  // the last core declines its guard: the master loads its images and rebinds them with its
  // map (foreign repair), and the host reads every core's defect-table row
  task automatic test_boot_guard_declined();
    bit ok;
    int declined;
    if (NUM_CORES < 2) begin
      fail("the case needs a second core as master");
      return;
    end
    declined = NUM_CORES - 1;
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    one_fault_each();
    engine_force(declined, 0);
    model.repair_kat_fail[declined] = 1'b1;
    repair_boot(CFG_SELFTEST | CFG_REBIND);
    check(model.plan_foreign[declined], $sformatf("model: %s, expected foreign repair", model.plan_summary()));
    repair_wait_done(ok);
    engine_release_all();
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) check_diagnosis(core);
    repair_check_release();
    repair_compare();
  endtask

  // the first master's engine stops in its first global step; the watchdog takes the role away
  // and the next candidate redoes the step
  task automatic test_boot_master_stall();
    bit ok;
    if (NUM_CORES < 3) begin
      fail("the case needs a declined core and two candidates");
      return;
    end
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    one_fault_each();
    engine_force(NUM_CORES - 1, 0);
    model.repair_kat_fail[NUM_CORES-1] = 1'b1;
    model.repair_master_stalls[0] = 1'b1;
    repair_boot(CFG_SELFTEST | CFG_REBIND, 32'h0, 32'd3000);
    check(model.plan_elections == 2, $sformatf("model: %s, expected a second election", model.plan_summary()));

    // core 0 runs its own rebinding first, so its engine stops only once the global phase began
    begin
      bit [31:0] coord;
      longint unsigned start;
      start = pg_tb_pkg::cycle;
      coord = '0;
      while (coord[6:4] < 3'd3 && pg_tb_pkg::cycle - start < 400000) begin
        reg_read(`PG_REG_COORD, coord);
        repeat (8) @(posedge clk);
      end
      check(coord[6:4] == 3'd3 && coord[3] && coord[2:0] == 3'd0,
            $sformatf("COORD 0x%04h: expected core 0 elected in the global phase", coord));
    end
    engine_force(0, 1);
    repair_wait_done(ok);
    engine_release_all();
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask

  // every guard declines: no candidate, every task unassigned
  task automatic test_boot_all_declined();
    bit ok;
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    for (int core = 0; core < NUM_CORES; core++) begin
      engine_force(core, 0);
      model.repair_kat_fail[core] = 1'b1;
    end
    repair_boot(CFG_SELFTEST | CFG_REBIND);
    repair_wait_done(ok);
    engine_release_all();
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask
