  // Boot repair cases of the coordinator: one fault on every core, the only multiplier of a
  // core, a failing master, no candidate, a held self-test, load errors and a reset in the
  // middle of repair. Expected hosts, states and COORD come from the model's plan.

  localparam int BOOT_REPAIR_LIMIT = 200000;

  // self-test of a core that never completes; blocks of cores that are not built keep the
  // dispatch below legal
  for (genvar core = 0; core < `PG_MAX_CORES; core++) begin : g_selftest_force
    if (core < NUM_CORES) begin : g_present
      task automatic hold();
        force dut.g_core[core].u_core.u_selftest.pattern_enable = 1'b0;
      endtask

      task automatic free();
        release dut.g_core[core].u_core.u_selftest.pattern_enable;
      endtask
    end else begin : g_present
      task automatic hold();
      endtask

      task automatic free();
      endtask
    end
  end

  task automatic selftest_force(int core, bit hold);
    case (core)
      0: if (hold) g_selftest_force[0].g_present.hold(); else g_selftest_force[0].g_present.free();
      1: if (hold) g_selftest_force[1].g_present.hold(); else g_selftest_force[1].g_present.free();
      2: if (hold) g_selftest_force[2].g_present.hold(); else g_selftest_force[2].g_present.free();
      3: if (hold) g_selftest_force[3].g_present.hold(); else g_selftest_force[3].g_present.free();
      4: if (hold) g_selftest_force[4].g_present.hold(); else g_selftest_force[4].g_present.free();
      5: if (hold) g_selftest_force[5].g_present.hold(); else g_selftest_force[5].g_present.free();
      6: if (hold) g_selftest_force[6].g_present.hold(); else g_selftest_force[6].g_present.free();
      default: if (hold) g_selftest_force[7].g_present.hold(); else g_selftest_force[7].g_present.free();
    endcase
  endtask

  task automatic hold_selftest(int core);
    selftest_force(core, 1'b1);
    model.repair_diag_blocked[core] = 1'b1;
  endtask

  task automatic release_selftest();
    for (int core = 0; core < NUM_CORES; core++) selftest_force(core, 1'b0);
  endtask

  // operators that have a twin in their core, one per core in turn
  function automatic void one_fault_each();
    perf_case_t cases[$];
    perf_cases(cases);
    for (int core = 0; core < NUM_CORES; core++)
      plant_operator(core, cases[(3 * core + 2) % cases.size()].unit, cases[(3 * core + 2) % cases.size()].operator_index);
  endfunction

  // random programs of most of the program TCM, so that loads and rebinding take their
  // full time
  function automatic void long_tasks(int bundles);
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_random_program generator;
      generator = new(views[core], 9100 + core, bundles);
      images[core].take(generator.generate_program(core));
      fill_data(images[core], DATA_BYTES / 4, 77 * core + 5);
      images[core].req[3] = 1'b1;
    end
  endfunction

  // four cores (eight at the maximal build) with one operator fault each, booted by the strap
  // with the reset values of REPAIR_CFG; the time from reset release to STATUS.DONE
  task automatic test_boot_one_fault_each();
    bit ok;
    bit [31:0] boot_cycles;
    repair_setup();
    long_tasks(900);
    one_fault_each();
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
      note($sformatf("core %0d faults:%s", core, planted[core]));
    end
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b1;
    boot_table_addr <= TABLE_ADDR;
    reset_cluster();
    model.boot_from_table_with_repair(TABLE_ADDR, 1'b1);
    run_model();
    repair_wait_done(ok, 2 * BOOT_REPAIR_LIMIT);
    if (!ok) return;
    reg_read(`PG_REG_BOOT_CYCLES, boot_cycles);
    $display("boot repair cycles: BOOT_CYCLES %0d, %0d from reset release to STATUS.DONE seen by polling, %0d cores, %0d units, %0d bundles per image",
             boot_cycles, repair_boot_end - release_cycle, NUM_CORES, NUM_UNITS, images[0].bundles.size());
    check(boot_cycles <= BOOT_REPAIR_LIMIT, $sformatf("boot repair took %0d cycles, limit %0d", boot_cycles,
                                                      BOOT_REPAIR_LIMIT));
    for (int core = 0; core < NUM_CORES; core++) check_diagnosis(core);
    repair_check_release();
    repair_compare();
  endtask

  // the only multiplier of core 1 of the heterogeneous build: the task moves to the spare core,
  // and in a second boot without a spare it swaps with core 0's task, which needs no multiplier
  task automatic test_boot_single_multiplier();
    if (NUM_CORES != 3 || views[1].units_with(CLASS_MAC) != 1) begin
      fail("the case needs the heterogeneous build, whose core 1 has one multiplier");
      return;
    end
    for (int round = 0; round < 2; round++) begin
      bit ok;
      repair_setup();
      repair_tasks(round == 0 ? 2 : 3, round == 0 ? 8'b010 : 8'b110);
      plant_operator(1, views[1].nth_unit_with(CLASS_MAC, 0), `PG_OPERATOR_MAC);
      repair_boot(CFG_SELFTEST | CFG_REBIND);
      check(model.plan_moved[1], $sformatf("model: task 1 not moved (%s)", model.plan_summary()));
      repair_wait_done(ok);
      if (!ok) continue;
      repair_check_release();
      repair_compare();
    end
  endtask

  // the first master loses its role when its transfer for the moved task gets an error, and the
  // second one redoes the step. Core 0, the first master, has an operator fault of its own
  task automatic test_boot_master_failure();
    bit ok;
    bit [31:0] first_error;
    bit [31:0] second_error;
    if (NUM_CORES < 3) begin
      fail("the case needs a spare core and two candidates");
      return;
    end
    repair_setup();
    repair_tasks(NUM_CORES - 1, 8'h00);
    one_fault_each();

    // task 1's local load stops at the program error, the master's reload at the data error
    first_error = PROG_AREA + PROG_STRIDE + 32'h20;
    second_error = DATA_AREA + DATA_STRIDE + 32'h10;
    u_mem.set_error_line_once(first_error, RESP_SLVERR_CODE);
    u_mem.set_error_line_once(second_error, RESP_SLVERR_CODE);
    model.repair_load_failures[1] = 2;
    skip_ext_line.delete();
    u_mem.set_backpressure(60);
    u_mem.set_latency(1, 8);
    repair_boot(CFG_SELFTEST | CFG_REBIND);
    check(model.plan_elections == 2, $sformatf("model: %s, expected a second election", model.plan_summary()));
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask

  // a core whose self-test never completes: the barrier ends at BARRIER_LIMIT, the core stays
  // halted and its task moves to the spare
  task automatic test_boot_diagnosis_incomplete();
    bit ok;
    if (NUM_CORES < 2) begin
      fail("the case needs a spare core");
      return;
    end
    repair_setup();
    repair_tasks(NUM_CORES - 1, 8'h00);
    hold_selftest(0);
    repair_boot(CFG_SELFTEST | CFG_REBIND, 32'd60000);
    repair_wait_done(ok);
    release_selftest();
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask

  // no core passes its guard: every task is unassigned and boot ends with ERROR rather than
  // waiting for a master. On the one-core build this is the single declined core
  task automatic test_boot_no_candidate();
    bit ok;
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    for (int core = 0; core < NUM_CORES; core++) hold_selftest(core);
    repair_boot(CFG_SELFTEST | CFG_REBIND, 32'd40000);
    check(model.plan_master < 0 && model.boot_error, $sformatf("model: %s", model.plan_summary()));
    repair_wait_done(ok);
    release_selftest();
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask

  // load errors in each load step under backpressure: a program image and a data image fail
  // once in the local phase and load on spare cores, then a data image that always fails
  // costs every master its role and leaves its task unassigned
  task automatic test_boot_axi_errors();
    for (int round = 0; round < 2; round++) begin
      bit ok;
      int tasks;
      repair_setup();
      tasks = (NUM_CORES + 1) / 2;
      repair_tasks(tasks, 8'h00);
      u_mem.set_backpressure(50);
      u_mem.set_latency(1, 12);
      skip_ext_line.delete();
      if (round == 0) begin
        u_mem.set_error_line_once(PROG_AREA + 32'h40, RESP_SLVERR_CODE);
        model.repair_load_failures[0] = 1;
        if (tasks > 1) begin
          u_mem.set_error_line_once(DATA_AREA + DATA_STRIDE + 32'h20, RESP_DECERR_CODE);
          model.repair_load_failures[1] = 1;
        end
      end else begin
        u_mem.set_error_line(DATA_AREA + 32'h10, RESP_SLVERR_CODE);
        model.repair_load_failures[0] = 1000;
      end
      repair_boot(CFG_SELFTEST | CFG_REBIND);
      repair_wait_done(ok);
      u_mem.clear_error_lines();
      if (!ok) continue;
      repair_check_release();
      repair_compare();
    end
  endtask

  // main reset in the middle of self-test and again in the middle of the loads, each followed by
  // a host access in the first cycle after release; the third boot completes and is compared
  task automatic test_boot_reset_repair();
    bit ok;
    int delay;
    repair_setup();
    long_tasks(400);
    one_fault_each();
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b1;
    boot_table_addr <= TABLE_ADDR;
    for (int round = 0; round < 2; round++) begin
      reset_cluster();
      repeat (round == 0 ? 6000 : 13000) @(posedge clk);
      note($sformatf("main reset in the middle of repair, after %0d cycles", pg_tb_pkg::cycle - release_cycle));
      rst_n <= 1'b0;
      @(posedge clk);
      delay = u_host.max_delay;
      u_host.max_delay = 0;
      fork
        begin
          bit [31:0] value;
          bit [1:0] resp;
          u_host.read32(`PG_REG_ID, value, resp);
          check(resp == RESP_OKAY_CODE && value == `PG_ID_VALUE,
                $sformatf("host read in the first cycle after reset: 0x%08h, answer %0d", value, resp));
        end
      join_none
      repeat (8) @(posedge clk);
      rst_n <= 1'b1;
      wait fork;
      u_host.max_delay = delay;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
    end
    reset_cluster();
    model.boot_from_table_with_repair(TABLE_ADDR, 1'b1);
    run_model();
    repair_wait_done(ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) check_diagnosis(core);
    repair_check_release();
    repair_compare();
  endtask
