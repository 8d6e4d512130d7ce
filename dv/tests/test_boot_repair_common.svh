  // Boot with self-test and repair. The fault plant forces stuck bits before boot, the test
  // states what diagnosis must find, and the model decides from that and from what the test
  // makes go wrong (held self-test, declined guard, stalled or failing master, load errors)
  // which core runs which task.
  localparam int RF_OPERATOR = 0;
  localparam int RF_MUX = 1;
  localparam int RF_PATH = 2;
  localparam bit [39:0] REPAIR_STUCK = 40'h10;
  localparam bit [31:0] CFG_SELFTEST = 32'h1;
  localparam bit [31:0] CFG_REBIND = 32'h2;

  bit [31:0] expect_fmap_op[NUM_CORES];
  bit [31:0] expect_fmap_mux[NUM_CORES];
  bit [31:0] expect_fmap_path[NUM_CORES][8];
  string planted[NUM_CORES];
  longint unsigned repair_boot_start;
  longint unsigned repair_boot_end;

  function automatic void repair_setup();
    setup_environment();
    u_plant.clear();
    u_mem.clear_memory();
    u_mem.clear_error_lines();
    u_mem.set_backpressure(100);
    u_mem.set_latency(2, 2);
    for (int core = 0; core < NUM_CORES; core++) begin
      expect_fmap_op[core] = '0;
      expect_fmap_mux[core] = '0;
      for (int consumer = 0; consumer < 8; consumer++) expect_fmap_path[core][consumer] = '0;
      planted[core] = "";
    end
    model.repair_clear();
  endfunction

  // a forwarding session runs when its producer has an ALU or a shifter whose own session
  // passed, which passes the value unchanged; else it is skipped and its bits stay clear
  function automatic bit path_session_runs(int core, int producer);
    return (views[core].ops[producer][`PG_OPERATOR_ALU] && !expect_fmap_op[core][3*producer+`PG_OPERATOR_ALU]) ||
        (views[core].ops[producer][`PG_OPERATOR_SHIFT] && !expect_fmap_op[core][3*producer+`PG_OPERATOR_SHIFT]);
  endfunction

  // the session of the faulty element fails, and no other: a forwarding session never passes its
  // values through an operator whose session failed
  function automatic void plant_operator(int core, int unit, int operator_index);
    u_plant.stuck_operator(core, unit, operator_index, REPAIR_STUCK, REPAIR_STUCK);
    expect_fmap_op[core][3*unit+operator_index] = 1'b1;
    planted[core] = {planted[core], $sformatf(" unit %0d %s", unit, operator_name(operator_index))};
  endfunction

  // a faulty mux fails every operator session of its unit and every path session into its
  // operand that runs; the sessions from its own unit are skipped, as all its operators failed
  function automatic void plant_mux(int core, int unit, int operand);
    u_plant.stuck_mux(core, unit, operand, REPAIR_STUCK[31:0], REPAIR_STUCK[31:0]);
    expect_fmap_mux[core][2*unit+operand] = 1'b1;
    for (int operator_index = 0; operator_index < 3; operator_index++)
      if (views[core].ops[unit][operator_index]) expect_fmap_op[core][3*unit+operator_index] = 1'b1;
    for (int producer = 0; producer < NUM_UNITS; producer++)
      if (path_session_runs(core, producer))
        for (int path = 0; path < 2; path++) expect_fmap_path[core][unit][16*operand+2*producer+path] = 1'b1;
    planted[core] = {planted[core], $sformatf(" unit %0d mux %s", unit, operand ? "B" : "A")};
  endfunction

  function automatic void plant_path(int core, int consumer, int operand, int producer, int path);
    u_plant.stuck_path(core, consumer, operand, producer, path, REPAIR_STUCK[31:0], REPAIR_STUCK[31:0]);
    expect_fmap_path[core][consumer][16*operand+2*producer+path] = 1'b1;
    planted[core] = {planted[core], $sformatf(" %s path %0d to unit %0d operand %s", path ? "write-back" : "result",
                                              producer, consumer, operand ? "B" : "A")};
  endfunction

  // a short task: ALU and memory always, a multiply when asked
  function automatic pg_program build_repair_task(int core, int task_index, bit multiply);
    pg_program prog;
    prog = new(views[core]);
    void'(prog.add2(enc_movi(1, 300 + task_index), enc_movi(2, DATA_DST)));
    prog.load_constant(3, SCRATCH_AREA + SCRATCH_STRIDE * task_index);
    void'(prog.add2(enc_ldw(4, 2, 4), enc_mfsr(6, SR_TASK_ID)));
    if (multiply) void'(prog.add1(enc_mul(7, 1, 1, 0)));
    else void'(prog.add1(enc_movi(7, 9)));
    prog.nops(2);
    void'(prog.add2(enc_add(5, 4, 1), enc_sub(8, 7, 1)));
    void'(prog.add2(enc_stw(5, 3, 0), enc_stw(6, 2, 'h100)));
    void'(prog.add2(enc_stw(8, 3, 4), enc_stw(7, 2, 'h104)));
    prog.finish();
    return prog;
  endfunction

  function automatic void repair_tasks(int count, bit [7:0] multiply);
    images.delete();
    for (int task_index = 0; task_index < count; task_index++) begin
      pg_task_image image;
      image = new(task_index);
      image.take(build_repair_task(task_index, task_index, multiply[task_index]));
      fill_data(image, 16, 32'h6100 + task_index);
      image.req[3] = 1'b1;
      images.push_back(image);
    end
  endfunction

  // boot through the host with REPAIR_CFG; without self-test the host writes the expected map
  // with chain_descriptor set, core 0's transfer controller starts that chain just before boot
  task automatic repair_boot(bit [31:0] repair_cfg, input bit [31:0] barrier_limit = 0,
                             input bit [31:0] watchdog_limit = 0, input bit [31:0] chain_descriptor = 0,
                             input bit delay_only = 0);
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
      if (planted[core] != "") note($sformatf("core %0d faults:%s", core, planted[core]));
    end
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    repair_boot_start = pg_tb_pkg::cycle;
    reg_write(`PG_REG_REPAIR_CFG, repair_cfg);
    if (barrier_limit != 0) reg_write(`PG_REG_BARRIER_LIMIT, barrier_limit);
    if (watchdog_limit != 0) reg_write(`PG_REG_WATCHDOG_LIMIT, watchdog_limit);
    if (!repair_cfg[0])
      for (int core = 0; core < NUM_CORES; core++) begin
        reg_write(repair_reg(core, `PG_REP_FMAP_OP), expect_fmap_op[core]);
        reg_write(repair_reg(core, `PG_REP_FMAP_MUX), expect_fmap_mux[core]);
        for (int consumer = 0; consumer < NUM_UNITS; consumer++)
          reg_write(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), expect_fmap_path[core][consumer]);
      end
    if (delay_only)
      for (int core = 0; core < NUM_CORES; core++) reg_write(repair_reg(core, `PG_REP_ROUTER), 32'h1);
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    if (chain_descriptor != 0) begin
      reg_write(xfer_reg(0, `PG_XFER_DESC), chain_descriptor);
      reg_write(xfer_reg(0, `PG_XFER_CTRL), 32'h1);
    end
    reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table_with_repair(TABLE_ADDR, repair_cfg[0]);
    note($sformatf("model: %s", model.plan_summary()));
    for (int core = 0; core < NUM_CORES; core++)
      failed_cores[core] = model.plan_state[core] == int'(`PG_ST_REPAIR_FAILED) && !model.running[core];

    // the core of an unassigned task stays halted, in whatever state it reported
    for (int task_index = 0; task_index < images.size(); task_index++)
      if (model.plan_unassigned[task_index] && !model.running[task_index]) failed_cores[task_index] = 1'b1;
    run_model();
  endtask

  // boot end with the status the model expects
  task automatic repair_wait_done(output bit ok, input int max_cycles = 600000);
    bit [31:0] status;
    wait_status(32'h2, max_cycles, "boot done", ok, status);
    repair_boot_end = pg_tb_pkg::cycle;
    if (!ok) return;
    check(status[2] == model.boot_error, $sformatf("boot ended with STATUS 0x%08h, model error %0d", status,
                                                   model.boot_error));
  endtask

  // coordinator registers after release
  task automatic repair_check_release();
    bit [31:0] value;
    reg_read(`PG_REG_COORD, value);
    check(value[6:4] == 3'd4, $sformatf("COORD 0x%04h: PHASE %0d, expected released", value, value[6:4]));
    check(value[3] == (model.plan_master >= 0) && (model.plan_master < 0 || value[2:0] == 3'(model.plan_master)),
          $sformatf("COORD 0x%04h: master %0d valid %0d, model master %0d", value, value[2:0], value[3],
                    model.plan_master));
    check(value[15:12] == 4'(model.plan_elections), $sformatf("COORD 0x%04h: %0d elections, model %0d", value,
                                                              value[15:12], model.plan_elections));
    check(value[11:8] == 4'(model.plan_spares), $sformatf("COORD 0x%04h: %0d spares, model %0d", value, value[11:8],
                                                          model.plan_spares));
    for (int task_index = 0; task_index < images.size(); task_index++) begin
      reg_read(`PG_REG_TASK_STATE + 4 * task_index, value);
      if (model.plan_unassigned[task_index])
        check(value[4], $sformatf("TASK_STATE_%0d 0x%02h, expected UNASSIGNED", task_index, value));
      else
        check(!value[4] && value[2:0] == 3'd4, $sformatf("TASK_STATE_%0d 0x%02h, expected released", task_index, value));
      reg_read(`PG_REG_REMAP_BASE + 4 * task_index, value);
      if (!model.plan_unassigned[task_index])
        check(value[2:0] == 3'(model.plan_task_host[task_index]),
              $sformatf("REMAP_%0d %0d, model host %0d", task_index, value[2:0], model.plan_task_host[task_index]));
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(repair_reg(core, `PG_REP_DEFECT), value);
      check(value[8] == model.plan_diag_done[core] && value[11] == model.plan_guard_pass[core],
            $sformatf("core %0d DEFECT 0x%03h: DIAG_DONE %0d GUARD_PASS %0d, model %0d and %0d", core, value, value[8],
                      value[11], model.plan_diag_done[core], model.plan_guard_pass[core]));
    end
  endtask

  // the fault map as diagnosis wrote it, and the defect record in the data TCM
  task automatic check_diagnosis(int core);
    bit [31:0] value;
    bit [31:0] cycles;
    logic [38:0] word;
    reg_read(repair_reg(core, `PG_REP_FMAP_OP), value);
    check(value == expect_fmap_op[core], $sformatf("core %0d FMAP_OP 0x%08h, expected 0x%08h (%s)", core, value,
                                                   expect_fmap_op[core], planted[core]));
    reg_read(repair_reg(core, `PG_REP_FMAP_MUX), value);
    check(value == expect_fmap_mux[core], $sformatf("core %0d FMAP_MUX 0x%08h, expected 0x%08h (%s)", core, value,
                                                    expect_fmap_mux[core], planted[core]));
    for (int consumer = 0; consumer < NUM_UNITS; consumer++) begin
      reg_read(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), value);
      check(value == expect_fmap_path[core][consumer],
            $sformatf("core %0d FMAP_PATH_%0d 0x%08h, expected 0x%08h (%s)", core, consumer, value,
                      expect_fmap_path[core][consumer], planted[core]));
    end
    reg_read(repair_reg(core, `PG_REP_SELFTEST_CYCLES), cycles);
    check(cycles != 0, $sformatf("core %0d SELFTEST_CYCLES is zero after a self-test", core));

    // defect record
    backdoor_read(core, `PG_DEFECT_BASE, word);
    check(word[31:0] === 32'h5044_5200 + 32'(core), $sformatf("core %0d defect record MARKER 0x%08h", core, word[31:0]));
    backdoor_read(core, `PG_DEFECT_BASE + 4, word);
    check(word[31:0] === {20'h0, 4'b0001, 4'h0, model.healthy_classes(core, expect_fmap_op[core], expect_fmap_mux[core])},
          $sformatf("core %0d defect record DEFECT 0x%08h, expected classes 0x%0h with DIAG_DONE", core, word[31:0],
                    model.healthy_classes(core, expect_fmap_op[core], expect_fmap_mux[core])));
    backdoor_read(core, `PG_DEFECT_BASE + 8, word);
    check(word[31:0] === expect_fmap_op[core], $sformatf("core %0d defect record FMAP_OP 0x%08h", core, word[31:0]));
    backdoor_read(core, `PG_DEFECT_BASE + 'hC, word);
    check(word[31:0] === expect_fmap_mux[core], $sformatf("core %0d defect record FMAP_MUX 0x%08h", core, word[31:0]));
    for (int consumer = 0; consumer < 8; consumer++) begin
      backdoor_read(core, `PG_DEFECT_BASE + 'h10 + 4 * consumer, word);
      check(word[31:0] === ((consumer < NUM_UNITS) ? expect_fmap_path[core][consumer] : 32'h0),
            $sformatf("core %0d defect record FMAP_PATH_%0d 0x%08h", core, consumer, word[31:0]));
    end
    backdoor_read(core, `PG_DEFECT_BASE + 'h30, word);
    check(word[31:0] === cycles, $sformatf("core %0d defect record SELFTEST_CYCLES %0d, register %0d", core, word[31:0],
                                           cycles));
  endtask

  // results of every task against the model, which ran each on its planned host
  task automatic repair_compare();
    bit ok;
    bit [7:0] mask;
    mask = expected_tasks_ended();
    if (mask != 0) begin
      wait_tasks_ended(mask, ok);
      if (!ok) return;
    end
    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
  endtask
