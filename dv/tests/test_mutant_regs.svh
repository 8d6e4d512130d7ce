  // cores with a task read the register block over the crossbar, words and narrow lanes, while
  // the other half of the cores stay without a task and are counted as spares
  function automatic pg_program build_mutant_regs(int core, int task_index);
    pg_program prog;
    int rd;
    prog = new(views[core]);
    prog.init_state();
    prog.load_constant(1, `PG_ADDR_CSR_BASE);
    prog.load_constant(2, `PG_ADDR_CSR_BASE + `PG_REG_REMAP_BASE);
    prog.load_constant(3, `PG_ADDR_CSR_BASE + `PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * task_index);

    // global words
    void'(prog.add2(enc_ldw(4, 1, `PG_REG_ID), enc_ldw(5, 1, `PG_REG_CONFIG)));
    void'(prog.add2(enc_ldw(6, 1, `PG_REG_BOOT_TABLE), enc_ldw(7, 1, `PG_REG_NUM_TASKS)));
    void'(prog.add1(enc_ldw(8, 1, `PG_REG_UNIT_OPS + 4 * core)));

    // own task entry and the whole remap table
    for (int word = 0; word < 8; word += 2)
      void'(prog.add2(enc_ldw(9 + word, 3, 4 * word), enc_ldw(10 + word, 3, 4 * word + 4)));
    rd = 17;
    for (int entry = 0; entry < NUM_CORES; entry++) begin
      void'(prog.add1(enc_ldw(rd, 2, 4 * entry)));
      rd = (rd == 24) ? 17 : rd + 1;
    end

    // narrow lanes
    void'(prog.add2(enc_ldbu(25, 1, `PG_REG_ID + 1), enc_ldh(26, 1, `PG_REG_CONFIG + 2)));
    void'(prog.add2(enc_ldb(27, 1, `PG_REG_ID + 3), enc_ldhu(28, 1, `PG_REG_UNIT_OPS + 4 * core + 2)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_mutant_regs();
    bit ok;
    int tasks;
    int spares;
    bit [31:0] value;
    tasks = (NUM_CORES + 1) / 2;
    images.delete();
    for (int task_index = 0; task_index < tasks; task_index++) begin
      pg_task_image image;
      image = new(task_index);
      image.take(build_mutant_regs(task_index, task_index));
      images.push_back(image);
    end
    boot_and_run(BOOT_STRAP, ok);

    // without a fault every core ends diagnosis, so each core the model leaves without a task is a spare
    spares = 0;
    for (int core = 0; core < NUM_CORES; core++) if (model.core_task[core] < 0) spares++;
    check(spares == NUM_CORES - tasks, $sformatf("model: %0d cores without a task, expected %0d", spares,
                                                 NUM_CORES - tasks));
    reg_read(32'h02C, value);
    check(value[11:8] == 4'(spares), $sformatf("COORD.SPARES %0d, expected %0d", value[11:8], spares));
    check(value[6:4] == 3'd4, $sformatf("COORD.PHASE %0d, expected 4 (released)", value[6:4]));
    if (ok) compare_all();

    // interrupt status after a clean boot, and irq_host as the AND of status and enable
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[0] && !value[1], $sformatf("IRQ_STATUS 0x%08h after a clean boot, expected DONE without ERROR",
                                           value));
    reg_write(`PG_REG_IRQ_ENABLE, 32'h0);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b0, "irq_host high with IRQ_ENABLE clear");
    reg_write(`PG_REG_IRQ_ENABLE, 32'h1);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b1, "irq_host low with IRQ_STATUS.DONE enabled");
    reg_write(`PG_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    repeat (4) @(posedge clk);
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value == 32'h0, $sformatf("IRQ_STATUS 0x%08h after clearing every bit", value));
    check(irq_host === 1'b0, "irq_host high with IRQ_STATUS clear");

    // after a reset without a boot, no core reports diagnosis, guard or port results
    boot_auto <= 1'b0;
    reset_cluster();
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(`PG_REG_REPAIR_BASE + `PG_REG_REPAIR_STRIDE * core + `PG_REP_DEFECT, value);
      check(value[11:8] == 4'h0, $sformatf("core %0d DEFECT 0x%08h after reset, flags 11:8 must be clear", core,
                                           value));
    end
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value == 32'h0, $sformatf("IRQ_STATUS 0x%08h after reset", value));
  endtask
