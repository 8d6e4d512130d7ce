  // Access rights of the firewall: every rule from the host, allowed and refused, with no boot
  // running, during boot and while the cores run; stores of the cores' load-store ports; and
  // the repair ports' writes during a boot with self-test. The model's rights decide which
  // write is taken, and a refused one must answer DECERR and be logged.

  int fw_expected_refusals;
  bit [31:0] fw_expected_addr;

  // refusals at the host port are logged with the cluster address of the register block
  function automatic bit [31:0] fw_register_address(bit [31:0] offset);
    return `PG_ADDR_CSR_BASE + offset;
  endfunction

  // a host write, directly into the register block or through the window, against the model
  task automatic fw_host_write(bit [31:0] cluster_addr, bit [31:0] data, string what);
    bit [1:0] resp;
    bit allowed;
    allowed = model.write_allowed(pg_cluster_model::FW_HOST, -1, cluster_addr);
    if (cluster_addr >= `PG_ADDR_CSR_BASE && cluster_addr < `PG_ADDR_CSR_BASE + 32'h1_0000)
      u_host.write32(cluster_addr - `PG_ADDR_CSR_BASE, data, resp);
    else
      window_write(cluster_addr, data, 4'hF, resp);
    if (allowed) begin
      check(resp != RESP_DECERR_CODE, $sformatf("%s (0x%08h) refused, the rights allow it", what, cluster_addr));
      if (cluster_addr < `PG_ADDR_PTCM_BASE || cluster_addr >= `PG_ADDR_EXT_BASE)
        void'(model.cluster_write(-1, 16, cluster_addr, data, 4'hF));
    end else begin
      check(resp == RESP_DECERR_CODE, $sformatf("%s (0x%08h) answered %0d, expected a refusal", what, cluster_addr,
                                                resp));
      if (fw_expected_refusals < 255) fw_expected_refusals++;
      fw_expected_addr = cluster_addr;
    end
  endtask

  task automatic fw_check_log(int initiator, string when);
    bit [31:0] info;
    bit [31:0] addr;
    bit [31:0] status;
    reg_read(`PG_REG_FW_INFO, info);
    reg_read(`PG_REG_FW_ADDR, addr);
    reg_read(`PG_REG_IRQ_STATUS, status);
    if (fw_expected_refusals == 0) begin
      check(!info[31] && info[15:8] == 0, $sformatf("%s: FW_INFO 0x%08h, expected no refusal", when, info));
      return;
    end
    check(info[31] && info[15:8] == 8'(fw_expected_refusals) && (initiator < 0 || info[4:0] == 5'(initiator)),
          $sformatf("%s: FW_INFO 0x%08h, expected VALID, %0d refusals, initiator %0d", when, info, fw_expected_refusals,
                    initiator));
    if (initiator >= 0)
      check(addr == fw_expected_addr || addr[15:0] == fw_expected_addr[15:0] && fw_expected_addr[31:16] == 16'h3000,
            $sformatf("%s: FW_ADDR 0x%08h, expected 0x%08h", when, addr, fw_expected_addr));
    check(status[6], $sformatf("%s: IRQ_STATUS 0x%02h, bit 6 clear after a refusal", when, status));
  endtask

  task automatic fw_clear_log();
    bit [31:0] value;
    reg_write(`PG_REG_FW_INFO, 32'h8000_0000);
    reg_read(`PG_REG_FW_INFO, value);
    check(value[31] == 1'b0 && value[15:8] == 0, $sformatf("FW_INFO 0x%08h after clearing VALID", value));
    reg_write(`PG_REG_IRQ_STATUS, 32'h40);
    fw_expected_refusals = 0;
  endtask

  // every register the rights table names, on core 0 and on the last core
  task automatic fw_host_registers(string when);
    int last;
    last = NUM_CORES - 1;
    fw_host_write(fw_register_address(`PG_REG_TASK_BASE + 4 * `PG_TASK_FLAGS), 32'h0, {when, ", TASK_0_7"});
    fw_host_write(fw_register_address(`PG_REG_NUM_TASKS), 32'(images.size()), {when, ", NUM_TASKS"});
    fw_host_write(fw_register_address(`PG_REG_BOOT_TABLE), TABLE_ADDR, {when, ", BOOT_TABLE"});
    fw_host_write(fw_register_address(`PG_REG_REMAP_BASE), 32'h0, {when, ", REMAP_0"});
    fw_host_write(fw_register_address(`PG_REG_REPAIR_CFG), 32'h3, {when, ", REPAIR_CFG"});
    fw_host_write(fw_register_address(`PG_REG_BARRIER_LIMIT), 32'h0002_0000, {when, ", BARRIER_LIMIT"});
    fw_host_write(fw_register_address(`PG_REG_WATCHDOG_LIMIT), 32'h0000_4000, {when, ", WATCHDOG_LIMIT"});
    fw_host_write(fw_register_address(core_reg(last, `PG_CORE_ENTRY)), 32'h0, {when, ", CORE ENTRY"});
    fw_host_write(fw_register_address(core_reg(last, `PG_CORE_CTRL)), 32'h0, {when, ", CORE CTRL"});
    fw_host_write(fw_register_address(xfer_reg(last, 0)), 32'h0, {when, ", XFER DESC"});
    fw_host_write(fw_register_address(xfer_reg(last, 4)), 32'h0, {when, ", XFER CTRL"});
    fw_host_write(fw_register_address(repair_reg(last, `PG_REP_REPAIR_CTRL)), 32'h0, {when, ", REPAIR_CTRL"});
    fw_host_write(fw_register_address(repair_reg(last, `PG_REP_ROUTER)), 32'h0, {when, ", ROUTER"});
    fw_host_write(fw_register_address(repair_reg(last, `PG_REP_REBIND_LEN)), 32'h0, {when, ", REBIND_LEN"});
    fw_host_write(fw_register_address(repair_reg(0, `PG_REP_FMAP_OP)), 32'h0, {when, ", FMAP_OP"});
    fw_host_write(fw_register_address(repair_reg(last, `PG_REP_FMAP_PATH + 4 * (NUM_UNITS - 1))), 32'h0,
                  {when, ", FMAP_PATH"});
    fw_host_write(fw_register_address(repair_reg(0, `PG_REP_KEY)), 32'h4B45_5931, {when, ", KEY"});
    fw_host_write(fw_register_address(`PG_REG_IRQ_ENABLE), 32'h0, {when, ", IRQ_ENABLE"});
    fw_host_write(`PG_ADDR_DTCM_BASE + (32'(last) << `PG_WINDOW_SHIFT) + 32'h3100, 32'h1234_5678,
                  {when, ", data TCM word"});
    fw_host_write(`PG_ADDR_DTCM_BASE + (32'(last) << `PG_WINDOW_SHIFT) + `PG_DEFECT_BASE + 32'h80, 32'h0,
                  {when, ", defect record"});
    fw_host_write(`PG_ADDR_PTCM_BASE + `PG_MARK_OFFSET + (32'(last) << `PG_WINDOW_SHIFT) + 32'h10, 32'h0,
                  {when, ", fallback mark"});
    fw_host_write(SCRATCH_AREA + 32'h800, 32'h5A5A_0001, {when, ", external memory"});
  endtask

  // a program that waits long enough for the host to write while it runs, then stores into
  // every kind of target
  function automatic pg_program build_firewall(int core, bit forbidden);
    pg_program prog;
    int other;
    other = (core + 1) % NUM_CORES;
    prog = new(views[core]);
    prog.init_state();
    prog.load_constant(1, 32'h0000_3000);
    prog.load_constant(2, `PG_ADDR_DTCM_BASE + (32'(other) << `PG_WINDOW_SHIFT) + `PG_DEFECT_BASE);
    prog.load_constant(3, `PG_ADDR_CSR_BASE);
    prog.load_constant(4, `PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT));
    prog.load_constant(5, SCRATCH_AREA + SCRATCH_STRIDE * core);
    prog.load_constant(6, `PG_DEFECT_BASE);
    prog.load_constant(10, `PG_ADDR_DTCM_BASE + (32'(other) << `PG_WINDOW_SHIFT) + 32'h3200);
    void'(prog.add2(enc_movi(7, 100 + core), enc_movi(8, 0)));
    void'(prog.add1(enc_loop(0, 2000, 4)));
    prog.nops(2);
    void'(prog.add1(enc_addi(8, 8, 1)));
    prog.nops(1);
    void'(prog.add1(enc_stw(7, 1, 0)));
    void'(prog.add1(enc_stw(7, 6, 'h80)));
    void'(prog.add1(enc_stw(7, 10, 4 * core)));
    if (forbidden) begin
      if (NUM_CORES > 1) void'(prog.add1(enc_stw(7, 2, 'h84)));
      void'(prog.add1(enc_stw(7, 3, `PG_REG_IRQ_ENABLE)));
      void'(prog.add1(enc_stw(7, 4, 0)));
    end
    void'(prog.add1(enc_stw(8, 5, 0)));
    void'(prog.add1(enc_ldw(9, 3, `PG_REG_ID)));
    prog.nops(2);
    void'(prog.add1(enc_stw(9, 5, 4)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_firewall();
    bit ok;
    bit [31:0] value;

    // no boot runs and every core is halted
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_firewall(core, 1'b0));
      images[core].req[3] = 1'b1;
    end
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    fw_expected_refusals = 0;
    fw_host_registers("no boot, cores halted");
    fw_check_log(16, "after the writes with no boot running");
    fw_clear_log();

    // during boot every boot register and every program TCM is closed to the host
    reg_write(`PG_REG_REPAIR_CFG, 32'h3);
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    reg_write(`PG_REG_CTRL, 32'h2);
    model.fw_boot_running = 1'b1;
    fw_host_registers("during boot");
    fw_check_log(16, "during boot");
    model.firewall_reset();
    model.boot_from_table(TABLE_ADDR);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;

    // the cores run their wait loop: their program TCMs, maps and router modes are closed
    for (int core = 0; core < NUM_CORES; core++) model.fw_core_halted[core] = 1'b0;
    fw_clear_log();
    fw_host_registers("cores running");
    fw_check_log(16, "while the cores run");
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    compare_all();

    // the load-store ports: own defect record allowed, another core's record, the register
    // block and program TCMs refused, every refusal a bus error of the core
    setup_environment();
    u_mem.clear_memory();
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_firewall(core, 1'b1));
      images[core].req[3] = 1'b1;
    end
    boot_and_run(BOOT_STRAP, ok);
    if (!ok) return;
    compare_all();
    fw_expected_refusals = model.fw_refusals;
    fw_expected_addr = model.fw_last_addr;
    check(model.fw_refusals == NUM_CORES * ((NUM_CORES > 1) ? 3 : 2),
          $sformatf("model refused %0d core stores, expected %0d", model.fw_refusals, NUM_CORES * ((NUM_CORES > 1) ? 3 : 2)));
    fw_check_log(-1, "after the cores' stores");
    reg_read(`PG_REG_FW_INFO, value);
    check(value[4:0] < 5'(NUM_CORES), $sformatf("FW_INFO 0x%08h: the last refusal is not a load-store port", value));
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(core_reg(core, `PG_CORE_ECC_STATUS), value);
      check(value[1], $sformatf("core %0d ECC_STATUS 0x%0h: refused stores raised no bus error", core, value));
    end

    // the repair ports write their maps, defect records and KEY words during a boot with
    // self-test, and none of that is refused
    fw_clear_log();
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    repair_boot(CFG_SELFTEST | CFG_REBIND);
    repair_wait_done(ok);
    if (!ok) return;
    fw_expected_refusals = 0;
    fw_check_log(-1, "after a boot with self-test");
    for (int core = 0; core < NUM_CORES; core++) check_diagnosis(core);
    repair_check_release();
    repair_compare();
  endtask
