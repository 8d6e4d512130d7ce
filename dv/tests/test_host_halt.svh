  task automatic host_halt(string when, output bit ok);
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h2);
    host_wait_halted(when, ok);
  endtask

  task automatic host_wait_halted(string when, output bit ok);
    bit [31:0] state;
    longint unsigned start;
    int issued;
    start = pg_tb_pkg::cycle;
    ok = 0;
    while (pg_tb_pkg::cycle - start < 20000) begin
      reg_read(core_reg(0, `PG_CORE_STATE), state);
      if (state[5]) begin
        ok = 1;
        break;
      end
    end
    check(ok, $sformatf("%s: core 0 not halted within 20000 cycles, STATE 0x%02h", when, state));
    if (!ok) return;
    check(state[3:0] == `PG_ST_HALTED && !state[4], $sformatf("%s: STATE 0x%02h, expected halted", when, state));
    issued = sync_model(0, 0, when);
    model_halted(0);
    model.fw_core_halted[0] = 1'b1;
  endtask

  task automatic host_start(int entry_bundle, string when);
    bit [31:0] state;
    reg_write(core_reg(0, `PG_CORE_ENTRY), 32'(entry_bundle));
    model.reg_write32(int'(core_reg(0, `PG_CORE_ENTRY)), 32'(entry_bundle));
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h1);
    model.debug_start(0);
    model.fw_core_halted[0] = 1'b0;
    repeat (10) @(posedge clk);
    reg_read(core_reg(0, `PG_CORE_STATE), state);
    check(state[3:0] == `PG_ST_RUNNING && state[4] && !state[5],
          $sformatf("%s: STATE 0x%02h after START, expected running", when, state));
  endtask

  // one host write into core 0's program TCM against the rights
  task automatic host_ptcm_write(bit [31:0] addr, string when);
    bit [1:0] resp;
    bit allowed;
    allowed = model.write_allowed(pg_cluster_model::FW_HOST, -1, addr);
    window_write(addr, 32'h0, 4'hF, resp);
    if (allowed) begin
      check(resp == RESP_SLVERR_CODE, $sformatf("%s: one word into a halted core's program TCM answered %0d, expected SLVERR",
                                                when, resp));
    end else begin
      check(resp == RESP_DECERR_CODE, $sformatf("%s: write into a running core's program TCM answered %0d, expected a refusal",
                                                when, resp));
      model.firewall_refuse(16, addr);
    end
    dbg_check_firewall_log(when);
  endtask

  task automatic test_host_halt_start();
    bit ok;
    int spin_halts;
    int split_halts;
    watchdog_limit = 3_000_000;
    debug_fault_map();
    debug_image();
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    configure_repair();
    debug_boot_start();
    debug_boot_wait(ok);
    if (!ok) return;

    // running in the spin: START is ignored and the program TCM is closed to the host
    repeat (300) @(posedge clk);
    reg_write(core_reg(0, `PG_CORE_ENTRY), 32'(dbg_at_exit));
    model.reg_write32(int'(core_reg(0, `PG_CORE_ENTRY)), 32'(dbg_at_exit));
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h1);
    host_ptcm_write(`PG_ADDR_PTCM_BASE + 32 * (dbg_at_exit + 40), "core 0 running");
    host_ptcm_write(`PG_ADDR_PTCM_BASE + `PG_MARK_OFFSET + 4 * (dbg_at_exit + 40), "mark of core 0 running");

    // halts at shifting phases, each followed by START at ENTRY elsewhere
    spin_halts = 0;
    split_halts = 0;
    for (int attempt = 0; attempt < 12; attempt++) begin
      string when;
      when = $sformatf("halt %0d", attempt);
      repeat (40 + 7 * attempt) @(posedge clk);
      host_halt(when, ok);
      if (!ok) return;
      if (model.pc[0] >= dbg_at_spin && model.pc[0] < dbg_at_spin + 3) begin
        spin_halts++;
        check(model.branches_owed(0) > 0, $sformatf("%s: halted in the spin with no delay slot owed", when));
      end
      if (model.pc[0] == dbg_at_split_loop + 3 || model.pc[0] == dbg_at_split_loop + 4) split_halts++;
      if (attempt == 0) host_ptcm_write(`PG_ADDR_PTCM_BASE + 32 * (dbg_at_exit + 40), "core 0 halted");
      host_start((attempt % 2 == 0) ? dbg_at_split_loop : dbg_at_spin, when);
    end
    note($sformatf("%0d halts in the spin, %0d in the loop over the split bundle", spin_halts, split_halts));
    check(spin_halts > 0 && split_halts > 0, "no halt in the spin or none in the split loop");

    // to the end of the program
    host_halt("last halt", ok);
    if (!ok) return;
    host_start(dbg_at_exit, "start at the exit");
    host_wait_halted("HALT operation of the exit", ok);
    if (!ok) return;
    check(!model.running[0] && model.task_ended[0], "the model did not reach the HALT operation of the exit");
    compare_all();
  endtask
