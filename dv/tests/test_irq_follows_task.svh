  localparam int IRQ_FIXED_VBASE = 'h100;

  // a long loop, a multiply when asked, and vectors at a VBASE shared by every core, because
  // the core a task ends up on is decided during boot
  function automatic pg_program irq_task_program(int core, int task_index, bit multiply, bit [31:0] sources);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    prog = new(views[core]);
    irq_program_start(prog);
    for (int r = 4; r < 16; r++) begin
      regs.push_back(r);
      values.push_back(32'h0F1E_2D3C * (r + 5 * task_index));
    end
    prog.load_constants(regs, values);
    void'(prog.add2(enc_movi(17, STORE_AREA), enc_mfsr(18, SR_TASK_ID)));
    if (multiply) void'(prog.add1(enc_mul(19, 4, 5, 0)));
    void'(prog.add1(enc_loop(0, 1200, 10)));
    for (int index = 0; index < 10; index++) void'(irq_alu_bundle(prog, 70 + index + task_index));
    void'(prog.add2(enc_stw(4, 17, 0), enc_stw(18, 17, 4)));
    prog.finish();
    if (prog.size() > IRQ_FIXED_VBASE) $fatal(1, "irq_task_program: %0d bundles overlap the vectors", prog.size());
    for (int source = 0; source < IRQ_SOURCES; source++) if (sources[source]) irq_put_vector(prog, IRQ_FIXED_VBASE, source);
    return prog;
  endfunction

  // task 1 needs a multiplier and core 1 has none left, so boot moves the task to another
  // core; line 1, routed to task 1, must then reach that core
  task automatic test_irq_follows_task();
    bit ok;
    int count;
    int host;
    if (NUM_CORES < 2) begin
      fail("the case needs a core to move the task to");
      return;
    end
    repair_setup();
    irq_reference_clear();
    count = NUM_CORES - 1;
    images.delete();
    for (int task_index = 0; task_index < count; task_index++) begin
      pg_task_image image;
      image = new(task_index);
      image.take(irq_task_program(task_index, task_index, task_index == 1, 32'h3));
      fill_data(image, 16, 32'h5A00 + task_index);
      image.req[3] = 1'b1;
      images.push_back(image);
    end
    for (int unit = 0; unit < NUM_UNITS; unit++)
      if (views[1].ops[unit][OPS_MAC]) begin
        u_plant.stuck_operator(1, unit, `PG_OPERATOR_MAC, REPAIR_STUCK, REPAIR_STUCK);
        expect_fmap_op[1][3 * unit + `PG_OPERATOR_MAC] = 1'b1;
      end
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
      irq_vbase[core] = IRQ_FIXED_VBASE;
    end

    // boot with the map written by the host and no self-test
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    reg_write(`PG_REG_REPAIR_CFG, 32'h0);
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_write(repair_reg(core, `PG_REP_FMAP_OP), expect_fmap_op[core]);
      reg_write(repair_reg(core, `PG_REP_FMAP_MUX), expect_fmap_mux[core]);
      for (int consumer = 0; consumer < NUM_UNITS; consumer++)
        reg_write(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), expect_fmap_path[core][consumer]);
    end
    irq_set_vbase();
    irq_route_write(0, 0, 1'b1, 3);
    irq_route_write(1, 1, 1'b1, 3);
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table_with_repair(TABLE_ADDR, 1'b0);
    note($sformatf("model: %s", model.plan_summary()));
    for (int core = 0; core < NUM_CORES; core++)
      failed_cores[core] = model.plan_state[core] == int'(`PG_ST_REPAIR_FAILED) && !model.running[core];
    host = model.plan_task_host[1];
    check(model.plan_moved[1] && host != 1 && host >= 0,
          $sformatf("model: task 1 not moved off core 1 (%s)", model.plan_summary()));
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();

    // each line to its task, a few times
    for (int index = 0; index < 6; index++) begin
      irq_pulse(index % 2);
      irq_wait_takes(index % 2, index / 2 + 1, 3000, $sformatf("line %0d to task %0d", index % 2, index % 2), ok);
      repeat (17 * index) @(posedge clk);
    end
    if (host >= 0)
      check(irq_takes_by_core[host][1] == 3 && irq_takes_by_core[1][1] == 0,
            $sformatf("line 1 taken %0d times by core %0d, the task's new core, and %0d times by core 1, expected 3 and 0",
                      irq_takes_by_core[host][1], host, irq_takes_by_core[1][1]));
    check(irq_takes_by_core[model.remap[0]][0] == 3, "line 0 not taken three times by the core of task 0");

    wait_tasks_ended(8'((1 << count) - 1), ok);
    if (!ok) return;
    irq_check_pending(32'h0000_FFFF, "at the end");
    irq_run_model();
    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
  endtask
