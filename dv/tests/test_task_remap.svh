  localparam int REMAP_LONG_PASSES = 2000;
  localparam int REMAP_EVENT_CYCLES = 200;
  localparam bit [31:0] REMAP_DESC_AREA = 32'h4050_0000;
  localparam bit [31:0] REMAP_BAD_TABLE = 32'h4060_0000;
  localparam bit [31:0] REMAP_SENTINEL = 32'hDEAD_0000;

  // tasks 0 and 1 on cores 2 and 3 at four cores, on cores 1 and 2 at three
  function automatic int remap_shifted(int task_index);
    return (task_index + NUM_CORES - 2) % NUM_CORES;
  endfunction

  // halts at once, or after a loop of one empty bundle
  function automatic pg_program remap_halt_program(int core, int passes);
    pg_program prog;
    prog = new(views[core]);
    if (passes > 0) begin
      void'(prog.add1(enc_loop(0, passes, 3)));
      prog.nops(3);
    end
    prog.finish();
    return prog;
  endfunction

  // stores its task index, its core index and a shifted value
  function automatic pg_program remap_store_program(int core, int task_index);
    pg_program prog;
    prog = new(views[core]);
    void'(prog.add2(enc_movi(1, 300 + task_index), enc_movi(2, STORE_AREA)));
    void'(prog.add2(enc_mfsr(3, SR_TASK_ID), enc_mfsr(4, SR_CORE_ID)));
    void'(prog.add1(enc_shli(5, 1, 3)));
    void'(prog.add2(enc_stw(3, 2, 0), enc_stw(4, 2, 4)));
    void'(prog.add1(enc_stw(5, 2, 8)));
    prog.finish();
    return prog;
  endfunction

  task automatic remap_write(int task_index, int core);
    reg_write(`PG_REG_REMAP_BASE + 4 * task_index, 32'(core));
    model.set_remap(task_index, core);
  endtask

  // the specification gives the event no latency, so it may take up to REMAP_EVENT_CYCLES
  task automatic remap_expect_ended_event(string name);
    bit [31:0] status;
    bit [31:0] pending;
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    status = '0;
    while (!status[2] && pg_tb_pkg::cycle - start < REMAP_EVENT_CYCLES) reg_read(`PG_REG_IRQ_STATUS, status);
    reg_read(`PG_REG_IRQ_PENDING, pending);
    check(status[2:0] == 3'b101, $sformatf("%s: IRQ_STATUS 0x%02h %0d cycles after every task ended, expected bits 0 and 2",
                                           name, status, REMAP_EVENT_CYCLES));
    check(pending[18:16] == 3'b101, $sformatf("%s: IRQ_PENDING 0x%08h after every task ended, expected sources 16 and 18",
                                              name, pending));
  endtask

  // two tasks on the shifted remap table, task 1 looping when passes is set
  task automatic remap_ended_case(string name, int passes);
    bit ok;
    bit [7:0] mask;
    setup_environment();
    images.delete();
    for (int task_index = 0; task_index < 2; task_index++) begin
      pg_task_image image;
      int core;
      core = remap_shifted(task_index);
      image = new(core);
      image.take(remap_halt_program(core, (task_index == 1) ? passes : 0));
      images.push_back(image);
    end
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    configure_repair();
    for (int task_index = 0; task_index < NUM_CORES; task_index++) remap_write(task_index, remap_shifted(task_index));
    note($sformatf("%s: tasks 0 and 1 on cores %0d and %0d", name, remap_shifted(0), remap_shifted(1)));
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table(TABLE_ADDR);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;

    // task 0 ended and task 1 still running; STATUS is read after the event bits, so a poll
    // counts only when task 1 had not ended at its STATUS read
    if (passes > 0) begin
      bit [31:0] irq_status;
      bit [31:0] pending;
      bit [31:0] status;
      longint unsigned start;
      int polls;
      wait_tasks_ended(8'h01, ok);
      if (!ok) return;
      polls = 0;
      status = '0;
      start = pg_tb_pkg::cycle;
      while (pg_tb_pkg::cycle - start < 20000) begin
        reg_read(`PG_REG_IRQ_STATUS, irq_status);
        reg_read(`PG_REG_IRQ_PENDING, pending);
        reg_read(`PG_REG_STATUS, status);
        if (status[9]) break;
        polls++;
        if (irq_status[2] || pending[18]) begin
          fail($sformatf("%s: IRQ_STATUS 0x%02h, IRQ_PENDING 0x%08h with task 1 still running, STATUS 0x%08h", name,
                         irq_status, pending, status));
          break;
        end
        repeat (32) @(posedge clk);
      end
      check(polls > 0 && status[9], $sformatf("%s: %0d polls while task 1 ran, STATUS 0x%08h", name, polls, status));
      note($sformatf("%s: %0d polls with task 1 running", name, polls));
    end

    mask = expected_tasks_ended();
    check(mask == 8'h03, $sformatf("%s: model ended tasks 0x%02h, expected 0x03", name, mask));
    wait_tasks_ended(mask, ok);
    if (!ok) return;
    remap_expect_ended_event(name);
    compare_all();
  endtask

  // every shifter of core 0 marked faulty by the host, so task 0 moves to the last core
  function automatic void remap_spare_setup();
    repair_setup();
    images.delete();
    for (int task_index = 0; task_index < NUM_CORES - 1; task_index++) begin
      pg_task_image image;
      image = new(task_index);
      image.take(remap_store_program(task_index, task_index));
      check(image.req[`PG_DEFECT_CLASS_SHIFT], $sformatf("test bug: task %0d does not need the shifter", task_index));
      images.push_back(image);
    end
    for (int unit = 0; unit < NUM_UNITS; unit++)
      if (views[0].ops[unit][OPS_SHIFT]) expect_fmap_op[0][3*unit+`PG_OPERATOR_SHIFT] = 1'b1;
  endfunction

  function automatic void remap_check_spare_plan(string name);
    check(model.plan_moved[0] && model.plan_task_host[0] == NUM_CORES - 1 && model.plan_master >= 0,
          $sformatf("%s: model %s, expected task 0 moved to core %0d by a master", name, model.plan_summary(),
                    NUM_CORES - 1));
  endfunction

  task automatic remap_spare_case();
    bit ok;
    bit [7:0] mask;
    remap_spare_setup();
    repair_boot(32'h0);
    remap_check_spare_plan("task 0 on the spare");
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    mask = expected_tasks_ended();
    wait_tasks_ended(mask, ok);
    if (!ok) return;
    remap_expect_ended_event("task 0 on the spare");
    repair_compare();
  endtask

  task automatic test_boot_tasks_ended_remap();
    watchdog_limit = 600000;
    if (NUM_CORES < 3) begin
      fail("boot_tasks_ended_remap needs three cores");
      return;
    end
    remap_ended_case("two HALT tasks", 0);
    remap_ended_case("task 1 looping", REMAP_LONG_PASSES);
    remap_spare_case();
  endtask

  // MFSR of the task index

  task automatic remap_wait_halted(int core, string when, output bit ok);
    bit [31:0] state;
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    ok = 0;
    repeat (40) @(posedge clk);
    while (pg_tb_pkg::cycle - start < 20000) begin
      reg_read(core_reg(core, `PG_CORE_STATE), state);
      if (state[5]) begin
        ok = 1;
        break;
      end
    end
    check(ok && state[3:0] == `PG_ST_HALTED, $sformatf("%s: core %0d STATE 0x%02h, expected halted", when, core, state));
  endtask

  // a START that was ignored leaves the sentinel in the stored words
  task automatic remap_clear_words(int core);
    bit [1:0] resp;
    for (int word = 0; word < 2; word++) begin
      window_write(`PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT) + STORE_AREA + 4 * word, REMAP_SENTINEL, 4'hF,
                   resp);
      check(resp == RESP_OKAY_CODE, $sformatf("window write into core %0d data TCM answered %0d", core, resp));
      model.dtcm_write32(core, STORE_AREA + 4 * word, REMAP_SENTINEL);
    end
  endtask

  task automatic remap_start(int core);
    reg_write(core_reg(core, `PG_CORE_ENTRY), 32'h0);
    model.reg_write32(int'(core_reg(core, `PG_CORE_ENTRY)), 32'h0);
    reg_write(core_reg(core, `PG_CORE_CTRL), 32'h1);
    model.debug_start(core);
  endtask

  // stored task and core index
  task automatic remap_check_words(string name, bit [7:0] cores);
    for (int core = 0; core < NUM_CORES; core++) begin
      logic [38:0] word;
      if (!cores[core]) continue;
      backdoor_read(core, STORE_AREA, word);
      check(word[31:0] === model.dtcm_read32(core, STORE_AREA),
            $sformatf("%s: core %0d read task index 0x%08h, model %0d", name, core, word[31:0],
                      model.dtcm_read32(core, STORE_AREA)));
      backdoor_read(core, STORE_AREA + 4, word);
      check(word[31:0] === 32'(core), $sformatf("%s: core %0d read core index 0x%08h", name, core, word[31:0]));
    end
  endtask

  // host writes of NUM_TASKS and the remap table, then every core started
  task automatic remap_mfsr_round(string name, int tasks, int remap[]);
    bit ok;
    string text;
    string indices;
    reg_write(`PG_REG_NUM_TASKS, 32'(tasks));
    model.reg_write32(int'(`PG_REG_NUM_TASKS), 32'(tasks));
    text = "";
    for (int task_index = 0; task_index < NUM_CORES; task_index++) begin
      remap_write(task_index, remap[task_index]);
      text = {text, $sformatf(" %0d", remap[task_index])};
    end
    for (int core = 0; core < NUM_CORES; core++) remap_clear_words(core);
    for (int core = 0; core < NUM_CORES; core++) remap_start(core);
    run_model();
    text = $sformatf("%s (NUM_TASKS %0d, REMAP%s)", name, tasks, text);
    for (int core = 0; core < NUM_CORES; core++) begin
      remap_wait_halted(core, text, ok);
      if (!ok) return;
    end
    indices = "";
    for (int core = 0; core < NUM_CORES; core++) indices = {indices, $sformatf(" %0d", model.task_of_core(core))};
    note($sformatf("%s: model task index of each core:%s", text, indices));
    remap_check_words(text, 8'hFF);
  endtask

  // program loads by host transfer chains
  task automatic remap_load_without_boot(output bit ok);
    ok = 1;
    install_tasks(TABLE_ADDR);
    foreach (images[core]) begin
      bit [31:0] descriptor;
      bit [31:0] value;
      longint unsigned start;
      descriptor = REMAP_DESC_AREA + 32'h100 * core;
      ext_write32(descriptor, task_word(core, 0));
      ext_write32(descriptor + 4, `PG_ADDR_PTCM_BASE + (core << `PG_WINDOW_SHIFT));
      ext_write32(descriptor + 8, 32'(32 * images[core].bundles.size()));
      ext_write32(descriptor + 12, 32'h0);
      reg_write(xfer_reg(core, `PG_XFER_DESC), descriptor);
      reg_write(xfer_reg(core, `PG_XFER_CTRL), 32'h1);
      start = pg_tb_pkg::cycle;
      value = '0;
      while (!value[1] && !value[2] && pg_tb_pkg::cycle - start < 20000)
        reg_read(xfer_reg(core, `PG_XFER_STATUS), value);
      check(value[3:0] == 4'b0010, $sformatf("core %0d program load by XFER: STATUS 0x%02h", core, value));
      if (value[3:0] != 4'b0010) ok = 0;
      model.load_program(core, images[core].bundles);
    end
  endtask

  task automatic test_mfsr_task_remap();
    bit ok;
    int remap[];
    int last;
    watchdog_limit = 600000;
    if (NUM_CORES < 3) begin
      fail("mfsr_task_remap needs three cores");
      return;
    end
    last = NUM_CORES - 1;
    remap = new[NUM_CORES];

    // no boot since reset
    setup_environment();
    one_task_per_core();
    foreach (images[core]) images[core].take(remap_store_program(core, 0));
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    remap_load_without_boot(ok);
    if (!ok) return;
    foreach (remap[task_index]) remap[task_index] = task_index;
    remap_mfsr_round("no boot, no task", 0, remap);
    remap_mfsr_round("no boot, identity", NUM_CORES, remap);
    foreach (remap[task_index]) remap[task_index] = (task_index + 1) % NUM_CORES;
    remap_mfsr_round("no boot, rotated", NUM_CORES, remap);
    foreach (remap[task_index]) remap[task_index] = last - task_index;
    remap_mfsr_round("no boot, reversed", NUM_CORES, remap);
    foreach (remap[task_index]) remap[task_index] = remap_shifted(task_index);
    remap_mfsr_round("no boot, shifted", NUM_CORES, remap);

    // core 0 named by no entry, core 1 by two
    foreach (remap[task_index]) remap[task_index] = (2 * (task_index / 2) + 1 < last) ? 2 * (task_index / 2) + 1 : last;
    remap_mfsr_round("no boot, a core named twice and one by none", NUM_CORES, remap);

    // entries at or above NUM_TASKS name no task
    foreach (remap[task_index]) remap[task_index] = last - task_index;
    remap_mfsr_round("no boot, fewer tasks than entries", (NUM_CORES + 1) / 2, remap);
    compare_destinations();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);

    // boot with the identity, then tasks 0 and NUM_CORES-1 swapped by the host
    setup_environment();
    u_mem.clear_memory();
    one_task_per_core();
    foreach (images[core]) images[core].take(remap_store_program(core, core));
    boot_and_run(BOOT_FETCH, ok);
    if (!ok) return;
    remap_check_words("after boot", 8'hFF);
    remap_write(0, last);
    remap_write(last, 0);
    remap_clear_words(0);
    remap_clear_words(last);
    remap_start(last);
    remap_start(0);
    run_model();
    remap_wait_halted(last, "core restarted after the swap", ok);
    if (!ok) return;
    remap_wait_halted(0, "core 0 restarted after the swap", ok);
    if (!ok) return;
    check(model.task_of_core(last) == 0 && model.task_of_core(0) == last,
          $sformatf("model: task index %0d on core %0d and %0d on core 0 after the swap", model.task_of_core(last), last,
                    model.task_of_core(0)));
    remap_check_words("after the swap", 8'(1 | (1 << last)));
    compare_all();
  endtask

  // COORD.MASTER_VALID from the start of a boot

  // one COORD read is presented with the FETCH write, so that the port takes it in the write's
  // cycle or after it, and the others follow back to back until a master shows, PHASE shows
  // release or max_cycles have passed
  task automatic master_fetch_watch(string name, int expected_master, int max_cycles);
    bit [1:0] resp;
    bit [1:0] first_resp;
    bit [31:0] value;
    bit [31:0] first;
    longint unsigned issued;
    longint unsigned answered;
    longint unsigned fetch_issued;
    longint unsigned fetched;
    int reads;
    fork
      u_host.direct_write(`PG_REG_CTRL, 32'h2, 4'hF, 200, resp, fetch_issued, fetched);
      u_host.direct_read(`PG_REG_COORD, 200, first, first_resp, issued, answered);
    join
    check(resp == RESP_OKAY_CODE && first_resp == RESP_OKAY_CODE,
          $sformatf("%s: CTRL.FETCH answered %0d, the COORD read beside it %0d", name, resp, first_resp));
    check(!first[3], $sformatf("%s: COORD 0x%04h in the read presented with CTRL.FETCH, MASTER_VALID set", name, first));
    value = first;
    reads = 1;
    while (!value[3] && value[6:4] != 3'd4 && answered - fetch_issued < max_cycles) begin
      u_host.direct_read(`PG_REG_COORD, 200, value, resp, issued, answered);
      require(resp == RESP_OKAY_CODE, $sformatf("%s: COORD read answered %0d", name, resp));
      reads++;
    end
    u_host.direct_idle();
    note($sformatf("%s: %0d COORD reads in %0d cycles from the FETCH request, first 0x%04h, last 0x%04h", name, reads,
                   answered - fetch_issued, first, value));
    if (expected_master >= 0)
      check(value[3] && value[2:0] == 3'(expected_master) && value[6:4] >= 3'd2 && reads > 1,
            $sformatf("%s: COORD 0x%04h after %0d reads, expected master %0d elected after reads without one", name,
                      value, reads, expected_master));
    else
      check(!value[3], $sformatf("%s: COORD 0x%04h, MASTER_VALID set in a boot without an election", name, value));
  endtask

  task automatic master_expect_valid(string name, int master);
    bit [31:0] value;
    reg_read(`PG_REG_COORD, value);
    check(value[3] && value[2:0] == 3'(master), $sformatf("%s: COORD 0x%04h, expected master %0d", name, value, master));
  endtask

  // next boot of the same table, the remap table at the identity or as the last boot left it
  task automatic master_next_model(bit identity);
    pg_cluster_model previous;
    previous = model;
    model = new(NUM_CORES, NUM_UNITS, NUM_REGS, UNIT_OPS_WIDE);
    model.repair_clear();
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
      failed_cores[core] = 1'b0;
    end
    install_tasks(TABLE_ADDR);
    for (int task_index = 0; task_index < NUM_CORES; task_index++)
      if (identity) remap_write(task_index, task_index);
      else model.set_remap(task_index, previous.remap[task_index]);
    clear_observed();
    u_mem.clear_log();
  endtask

  task automatic master_plan(string name);
    model.boot_from_table_with_repair(TABLE_ADDR, 1'b0);
    note($sformatf("%s: model %s", name, model.plan_summary()));
    for (int core = 0; core < NUM_CORES; core++)
      failed_cores[core] = model.plan_state[core] == int'(`PG_ST_REPAIR_FAILED) && !model.running[core];
    run_model();
  endtask

  // ELECTIONS is not compared, because the specification does not say whether it counts from
  // reset or from the start of boot
  task automatic master_check_boot(string name);
    bit ok;
    bit [31:0] value;
    repair_wait_done(ok);
    if (!ok) return;
    reg_read(`PG_REG_COORD, value);
    check(value[6:4] == 3'd4 && value[3] == (model.plan_master >= 0) &&
          (model.plan_master < 0 || value[2:0] == 3'(model.plan_master)) && value[11:8] == 4'(model.plan_spares),
          $sformatf("%s: COORD 0x%04h after release, model master %0d and %0d spares", name, value, model.plan_master,
                    model.plan_spares));
    for (int task_index = 0; task_index < images.size(); task_index++) begin
      reg_read(`PG_REG_REMAP_BASE + 4 * task_index, value);
      check(value[2:0] == 3'(model.plan_task_host[task_index]),
            $sformatf("%s: REMAP_%0d %0d, model host %0d", name, task_index, value[2:0], model.plan_task_host[task_index]));
    end
    for (int task_index = 0; task_index < images.size(); task_index++) begin
      remap_wait_halted(model.plan_task_host[task_index], name, ok);
      if (!ok) return;
    end
    compare_destinations();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
    for (int core = 0; core < NUM_CORES; core++)
      check(observed_issues[core] == model.bundles_executed[core],
            $sformatf("%s: core %0d issued %0d bundles, model %0d", name, core, observed_issues[core],
                      model.bundles_executed[core]));
  endtask

  task automatic test_boot_master_cleared();
    bit ok;
    bit [31:0] value;
    int master;
    watchdog_limit = 600000;
    if (NUM_CORES < 3) begin
      fail("boot_master_cleared needs a spare core and a master");
      return;
    end

    // first boot: task 0 moves to the spare and a master is elected
    remap_spare_setup();
    repair_boot(32'h0);
    remap_check_spare_plan("first boot");
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    repair_compare();
    master = model.plan_master;
    compare_counts = 0;

    // the same table with the remap table back at the identity: the same election again
    master_next_model(1'b1);
    master_expect_valid("before the second boot", master);
    master_plan("second boot");
    remap_check_spare_plan("second boot");
    master_fetch_watch("second boot", model.plan_master, 100000);
    master_check_boot("second boot");
    master = model.plan_master;

    // a header with more tasks than cores ends boot at once
    master_expect_valid("before the bad table", master);
    ext_write32(REMAP_BAD_TABLE, 32'(NUM_CORES + 1));
    reg_write(`PG_REG_BOOT_TABLE, REMAP_BAD_TABLE);
    master_fetch_watch("bad table", -1, 300);
    reg_read(`PG_REG_STATUS, value);
    check(value[2:0] == 3'b100, $sformatf("bad table: STATUS 0x%08h, expected ERROR alone", value));
    reg_read(`PG_REG_COORD, value);
    check(!value[3], $sformatf("bad table: COORD 0x%04h after boot ended, MASTER_VALID set", value));
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);

    // a third election, then the table with task 0 left on the spare, which needs no global work
    master_next_model(1'b1);
    master_plan("third boot");
    master_fetch_watch("third boot", model.plan_master, 100000);
    master_check_boot("third boot");
    master = model.plan_master;
    master_next_model(1'b0);
    master_expect_valid("before the boot without global work", master);
    master_plan("boot without global work");
    check(model.plan_master < 0 && model.plan_task_host[0] == NUM_CORES - 1,
          $sformatf("model: %s, expected no election and task 0 on core %0d", model.plan_summary(), NUM_CORES - 1));
    master_fetch_watch("boot without global work", -1, 100000);
    master_check_boot("boot without global work");
  endtask
