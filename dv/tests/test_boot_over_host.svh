  // Boot started by CTRL.FETCH while a self-test or rebinding that the host started through
  // REPAIR_CTRL still runs on core 0. Every point of a sweep starts from reset, and the FETCH
  // must find REPAIR_STATUS.BUSY set just before it, or the case was not reached.
  localparam int HOST_RUN_BODY = 48;
  localparam int HOST_RUN_DUMP = 'h3000;
  localparam int HOST_RUN_DUMP_BASE = 3;
  localparam int HOST_RUN_REBIND_LEN = 1024;
  localparam int HOST_RUN_BARRIER_LIMIT = 'h2_0000;
  localparam bit [31:0] HOST_RUN_CHAIN = SCRATCH_AREA + 32'h2_0000;
  localparam bit [31:0] HOST_RUN_FILLER = SCRATCH_AREA + 32'h3_0000;
  localparam bit [3:0] HOST_RUN_SELFTEST_DONE = 4'b0010;
  localparam bit [3:0] HOST_RUN_REBIND_ERROR = 4'b1000;

  longint unsigned host_run_start;
  longint unsigned host_run_fetch;

  // random ALU, SHIFT, MAC and load-store bundles, then every data register to the dump area
  function automatic pg_program host_run_program(int core, int unsigned seed);
    pg_random_program generator;
    pg_program prog;
    generator = new(views[core], seed, HOST_RUN_BODY);
    generator.control_ops = 0;
    prog = generator.prog;
    generator.begin_program(core, 3);
    for (int count = 0; count < HOST_RUN_BODY; count++) generator.random_bundle(0, HOST_RUN_BODY - count);
    prog.load_constant(HOST_RUN_DUMP_BASE, HOST_RUN_DUMP);
    for (int r = pg_random_program::FIRST_DATA_REG; r < NUM_REGS; r += 2) begin
      int index;
      int offset;
      index = prog.new_bundle();
      offset = 4 * (r - pg_random_program::FIRST_DATA_REG);
      prog.put(index, NUM_UNITS - 2, enc_stw(r, HOST_RUN_DUMP_BASE, offset));
      if (r + 1 < NUM_REGS) prog.put(index, NUM_UNITS - 1, enc_stw(r + 1, HOST_RUN_DUMP_BASE, offset + 4));
    end
    prog.finish();
    return prog;
  endfunction

  function automatic void host_run_tasks(int count);
    images.delete();
    for (int task_index = 0; task_index < count; task_index++) begin
      pg_task_image image;
      image = new(task_index);
      fill_data(image, DATA_BYTES / 4, 32'h3700 + task_index);
      image.take(host_run_program(task_index, 3700 + 31 * task_index));
      image.req[3] = 1'b1;
      images.push_back(image);
    end
  endfunction

  // reset with the tasks in memory, then the data TCM initialisation, which a window read waits for
  task automatic host_run_reset();
    bit [31:0] value;
    bit [1:0] resp;
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    window_read(`PG_ADDR_DTCM_BASE + 32'h10, value, resp);
    check(resp == RESP_OKAY_CODE && value == 32'h0,
          $sformatf("core 0 data TCM read after its initialisation: 0x%08h, response %0d", value, resp));
  endtask

  task automatic host_run_status(output bit [31:0] status);
    reg_read(repair_reg(0, `PG_REP_REPAIR_STATUS), status);
  endtask

  // REPAIR_CTRL of core 0, with BUSY seen right after it
  task automatic host_run_start_run(bit [31:0] command, string what);
    bit [31:0] status;
    reg_write(repair_reg(0, `PG_REP_REPAIR_CTRL), command);
    host_run_start = pg_tb_pkg::cycle;
    host_run_status(status);
    check(status[0], $sformatf("%s: REPAIR_STATUS 0x%0h right after REPAIR_CTRL, expected BUSY", what, status));
  endtask

  task automatic host_run_wait_idle(int max_cycles, string what, output bit ok, output bit [31:0] status);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    host_run_status(status);
    while (status[0] && pg_tb_pkg::cycle - start < max_cycles) begin
      repeat (8) @(posedge clk);
      host_run_status(status);
    end
    ok = !status[0];
    check(ok, $sformatf("%s: REPAIR_STATUS 0x%0h, still BUSY after %0d cycles", what, status, max_cycles));
  endtask

  // REPAIR_CFG, then CTRL.FETCH at the given cycle after the host run started. A rebinding
  // ends at its first write after the FETCH, so BUSY is read only before it.
  task automatic host_run_fetch_at(int delay, bit [31:0] repair_cfg, string what, output bit ok);
    bit [31:0] status;
    reg_write(`PG_REG_REPAIR_CFG, repair_cfg);
    while (pg_tb_pkg::cycle < host_run_start + longint'(delay)) @(posedge clk);
    host_run_status(status);
    ok = status[0];
    check(ok, $sformatf("%s: REPAIR_STATUS 0x%0h before the FETCH, BUSY already clear: case not reached", what,
                        status));
    if (!ok) return;
    reg_write(`PG_REG_CTRL, 32'h2);
    host_run_fetch = pg_tb_pkg::cycle;
    reg_read(`PG_REG_STATUS, status);
    ok = status[0];
    check(ok, $sformatf("%s: STATUS 0x%08h right after the FETCH, expected BUSY", what, status));
    note($sformatf("%s: FETCH %0d cycles after REPAIR_CTRL", what, host_run_fetch - host_run_start));
  endtask

  // a 1024-bundle image of random bundles for core 0's program TCM, moved there by a chain
  // that the host starts before its rebinding
  task automatic host_run_load_filler(output bit ok);
    pg_random_program generator;
    bit [31:0] status;
    longint unsigned start;
    generator = new(views[0], 3799, HOST_RUN_REBIND_LEN);
    generator.control_ops = 0;
    generator.begin_program(0, 3);
    while (generator.prog.size() < HOST_RUN_REBIND_LEN) generator.random_bundle(0, HOST_RUN_REBIND_LEN);
    foreach (generator.prog.bundles[index])
      for (int slot = 0; slot < 8; slot++)
        ext_write32(HOST_RUN_FILLER + 32'(32 * index + 4 * slot),
                    (slot < NUM_UNITS) ? generator.prog.bundles[index][32*slot+:32] : 32'h0);
    ext_write32(HOST_RUN_CHAIN, HOST_RUN_FILLER);
    ext_write32(HOST_RUN_CHAIN + 4, `PG_ADDR_PTCM_BASE);
    ext_write32(HOST_RUN_CHAIN + 8, 32'(32 * HOST_RUN_REBIND_LEN));
    ext_write32(HOST_RUN_CHAIN + 12, 32'h0);
    reg_write(xfer_reg(0, `PG_XFER_DESC), HOST_RUN_CHAIN);
    reg_write(xfer_reg(0, `PG_XFER_CTRL), 32'h1);
    start = pg_tb_pkg::cycle;
    status = 32'h1;
    while (status[`PG_XFER_STATUS_BUSY] && pg_tb_pkg::cycle - start < 100000) begin
      repeat (16) @(posedge clk);
      reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
    end
    ok = status[3:0] == 4'b0010;
    check(ok, $sformatf("XFER_0 STATUS 0x%02h after the image chain, expected DONE alone", status));
  endtask

  // FMAP words of core 0 from the host, as expected of the boot that follows
  task automatic host_run_write_map();
    reg_write(repair_reg(0, `PG_REP_FMAP_OP), expect_fmap_op[0]);
    reg_write(repair_reg(0, `PG_REP_FMAP_MUX), expect_fmap_mux[0]);
    for (int consumer = 0; consumer < NUM_UNITS; consumer++)
      reg_write(repair_reg(0, `PG_REP_FMAP_PATH + 4 * consumer), expect_fmap_path[0][consumer]);
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
    end
  endtask

  // the model's boot, after which no core is expected to fail and no task to move
  function automatic void host_run_model_boot();
    model.boot_from_table_with_repair(TABLE_ADDR, 1'b0);
    note($sformatf("model: %s", model.plan_summary()));
    for (int task_index = 0; task_index < images.size(); task_index++)
      check(!model.plan_moved[task_index] && !model.plan_unassigned[task_index] &&
            model.plan_task_host[task_index] == task_index,
            $sformatf("model: task %0d not on its own core (%s)", task_index, model.plan_summary()));
    run_model();
  endfunction

  // from the FETCH until boot and the host run have both ended. REPAIR_STATUS.BUSY lasts from
  // before the FETCH without a break, so BUSY read after STATUS and STATE means that the run
  // still went on when they were read: boot must neither have ended nor released core 0 then.
  task automatic host_run_watch_boot(string what, output bit ok, output bit [31:0] status);
    bit [31:0] boot_status;
    bit [31:0] state;
    bit released_busy;
    bit ended_busy;
    longint unsigned boot_end;
    longint unsigned run_end;
    released_busy = 1'b0;
    ended_busy = 1'b0;
    boot_end = 0;
    run_end = 0;
    boot_status = '0;
    status = 32'h1;
    while ((boot_end == 0 || run_end == 0) && pg_tb_pkg::cycle - host_run_fetch < 400000) begin
      if (boot_end == 0) reg_read(`PG_REG_STATUS, boot_status);
      reg_read(core_reg(0, `PG_CORE_STATE), state);
      host_run_status(status);
      if (boot_end == 0 && (boot_status[1] || boot_status[2])) boot_end = pg_tb_pkg::cycle;
      if (run_end == 0 && !status[0]) run_end = pg_tb_pkg::cycle;
      if (state[4] && status[0] && !released_busy) begin
        released_busy = 1'b1;
        fail($sformatf("%s: core 0 STATE 0x%02h while its host run was still BUSY (REPAIR_STATUS 0x%0h)", what, state,
                       status));
      end
      if (boot_end != 0 && status[0] && !ended_busy) begin
        ended_busy = 1'b1;
        fail($sformatf("%s: boot ended with STATUS 0x%08h while core 0's host run was still BUSY", what, boot_status));
      end
    end
    ok = boot_end != 0 && run_end != 0;
    check(boot_status[1] && !boot_status[2],
          $sformatf("%s: STATUS 0x%08h %0d cycles after the FETCH, expected DONE without ERROR", what, boot_status,
                    pg_tb_pkg::cycle - host_run_fetch));
    check(run_end != 0, $sformatf("%s: REPAIR_STATUS 0x%0h, still BUSY %0d cycles after the FETCH", what, status,
                                  pg_tb_pkg::cycle - host_run_fetch));
    note($sformatf("%s: boot ended %0d and the host run %0d cycles after the FETCH", what, boot_end - host_run_fetch,
                   run_end - host_run_fetch));
  endtask

  task automatic host_run_selftest_point(int delay);
    bit ok;
    bit [31:0] status;
    bit [31:0] value;
    string what;
    what = $sformatf("FETCH %0d cycles into the self-test", delay);
    repair_setup();
    host_run_tasks(1);
    host_run_reset();
    host_run_start_run(32'h1, what);
    host_run_fetch_at(delay, 32'h0, what, ok);
    if (!ok) return;
    host_run_model_boot();
    host_run_watch_boot(what, ok, status);
    if (!ok) return;
    check(status[3:0] == HOST_RUN_SELFTEST_DONE,
          $sformatf("%s: REPAIR_STATUS 0x%0h at the end, expected SELFTEST_DONE alone", what, status));
    reg_read(`PG_REG_FW_INFO, value);
    check(!value[31], $sformatf("%s: FW_INFO 0x%08h, expected no refusal", what, value));
    check_diagnosis(0);
    repair_check_release();
    repair_compare();
  endtask

  // a self-test of core 0 from the host, and CTRL.FETCH early, in the middle and near the end of it
  task automatic test_boot_over_host_selftest();
    bit ok;
    bit [31:0] status;
    int duration;
    int points[$];
    watchdog_limit = 1_500_000;

    // the self-test alone places the points
    repair_setup();
    host_run_tasks(1);
    host_run_reset();
    host_run_start_run(32'h1, "self-test alone");
    host_run_wait_idle(200000, "self-test alone", ok, status);
    if (!ok) return;
    duration = int'(pg_tb_pkg::cycle - host_run_start);
    check(status[3:0] == HOST_RUN_SELFTEST_DONE,
          $sformatf("self-test alone: REPAIR_STATUS 0x%0h, expected SELFTEST_DONE alone", status));
    check_diagnosis(0);
    note($sformatf("self-test alone: BUSY for about %0d cycles", duration));
    points = '{150, duration / 2, duration - 300};
    if (duration > 4000) points.insert(1, 2000);
    foreach (points[index]) host_run_selftest_point(points[index]);
  endtask

  task automatic host_run_rebind_point(int delay);
    bit ok;
    bit [31:0] status;
    bit [31:0] value;
    string what;
    what = $sformatf("FETCH %0d cycles into the rebinding", delay);
    repair_setup();
    host_run_tasks(4);
    plant_operator(0, views[0].nth_unit_with(CLASS_ALU, 1), `PG_OPERATOR_ALU);
    note($sformatf("core 0 faults:%s", planted[0]));
    host_run_reset();
    host_run_write_map();
    host_run_load_filler(ok);
    if (!ok) return;
    reg_write(repair_reg(0, `PG_REP_REBIND_LEN), HOST_RUN_REBIND_LEN);
    host_run_start_run(32'h2, what);
    host_run_fetch_at(delay, CFG_REBIND, what, ok);
    if (!ok) return;
    host_run_model_boot();
    host_run_watch_boot(what, ok, status);
    if (!ok) return;
    check(status[3:0] == HOST_RUN_REBIND_ERROR,
          $sformatf("%s: REPAIR_STATUS 0x%0h at the end, expected REBIND_ERROR alone", what, status));
    reg_read(`PG_REG_BOOT_CYCLES, value);
    check(value < HOST_RUN_BARRIER_LIMIT / 4,
          $sformatf("%s: BOOT_CYCLES %0d, expected well below BARRIER_LIMIT %0d", what, value, HOST_RUN_BARRIER_LIMIT));
    note($sformatf("%s: BOOT_CYCLES %0d", what, value));
    reg_read(repair_reg(0, `PG_REP_DEFECT), value);
    check(value[`PG_DEFECT_KAT_PASS] && value[`PG_DEFECT_PORT_PASS] && value[`PG_DEFECT_GUARD_PASS],
          $sformatf("%s: core 0 DEFECT 0x%03h, expected KAT_PASS, PORT_PASS and GUARD_PASS", what, value));
    reg_read(core_reg(0, `PG_CORE_STATE), value);
    check(value[3:0] != `PG_ST_REPAIR_FAILED, $sformatf("%s: core 0 STATE 0x%02h, set self-repair failed", what, value));
    for (int task_index = 0; task_index < images.size(); task_index++) begin
      reg_read(`PG_REG_REMAP_BASE + 4 * task_index, value);
      check(value[2:0] == 3'(task_index), $sformatf("%s: REMAP_%0d %0d, the task moved", what, task_index, value[2:0]));
    end
    reg_read(`PG_REG_FW_INFO, value);
    check(value[31] && value[4:0] == 5'd8 && value[15:8] != 0,
          $sformatf("%s: FW_INFO 0x%08h, expected a refusal of core 0's repair port (initiator 8)", what, value));
    reg_read(`PG_REG_FW_ADDR, value);
    check(value[31:20] == 12'h200, $sformatf("%s: FW_ADDR 0x%08h, expected a write into core 0's program TCM or marks",
                                             what, value));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[6], $sformatf("%s: IRQ_STATUS 0x%02h, bit 6 clear after a refusal", what, value));
    repair_check_release();
    repair_compare();
  endtask

  // a rebinding of core 0's program TCM from the host under a fault map, and CTRL.FETCH of four
  // tasks between 50 and 3,000 cycles into it
  task automatic test_boot_over_host_rebind();
    int points[$];
    points = '{50, 600, 1500, 3000};
    watchdog_limit = 1_500_000;
    if (NUM_CORES < 4) begin
      fail("boot_over_host_rebind needs four cores for its four tasks");
      return;
    end
    foreach (points[index]) host_run_rebind_point(points[index]);
  endtask
