  localparam bit [31:0] RESET_CORE_STATE = 32'h20;

  // a program long enough to be caught while it loads, and one that keeps storing while it runs
  function automatic pg_program build_reset(int core);
    pg_program prog;
    int loop_at;
    prog = new(views[core]);
    prog.init_state();
    prog.load_constant(1, SCRATCH_AREA + SCRATCH_STRIDE * core);
    void'(prog.add2(enc_movi(2, 1000 * core), enc_movi(4, 'h200)));
    loop_at = prog.add1(enc_loop(0, 200, 4));
    prog.nops(2);
    void'(prog.add1(enc_addi(2, 2, 1)));
    void'(prog.add2(enc_stw(2, 1, 0), enc_stw(2, 4, 0)));
    void'(prog.add1(enc_ldw(3, 1, 0)));
    void'(prog.add1(enc_add(5, 3, 2)));
    prog.nops(250);
    prog.finish();
    return prog;
  endfunction

  // every core halted in state startup, as after any reset that starts no boot
  task automatic expect_startup_states(string when);
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] state;
      reg_read(core_reg(core, `PG_CORE_STATE), state);
      check(state == RESET_CORE_STATE, $sformatf("core %0d STATE %s: 0x%08h, expected 0x%08h", core, when, state,
                                                 RESET_CORE_STATE));
    end
  endtask

  // main reset in the middle of a load and of a running program, each followed by an access
  // in the first cycle after release, and TAP resets in the middle of IDCODE shifts while the
  // cores run. only the last boot is compared with the model. the running programs are also
  // reset once with boot_auto low, which must leave every core in state startup
  task automatic test_reset();
    bit ok;
    bit [31:0] value;
    bit [1:0] resp;
    bit [63:0] out;
    bit [3:0] captured;
    longint unsigned start;
    int unsigned delay;

    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_reset(core));
    install_tasks(TABLE_ADDR);
    u_mem.set_backpressure(70);
    u_mem.set_latency(2, 10);

    // cores after a reset that starts no boot
    boot_auto <= 1'b0;
    reset_cluster();
    expect_startup_states("after reset");

    boot_auto <= 1'b1;
    boot_table_addr <= TABLE_ADDR;
    reset_cluster();

    // reset while the transfer controllers load the programs
    start = pg_tb_pkg::cycle;
    while (u_mem.read_bursts_by_id[8] < 4 && pg_tb_pkg::cycle - start < 200000) @(posedge clk);
    check(u_mem.read_bursts_by_id[8] >= 4, "core 0 never started to load its program");
    note($sformatf("main reset during the load, %0d bursts read by core 0", u_mem.read_bursts_by_id[8]));
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    delay = u_host.max_delay;
    u_host.max_delay = 0;
    fork
      begin
        bit [31:0] id_value;
        bit [1:0] id_resp;
        u_host.read32(`PG_REG_ID, id_value, id_resp);
        check(id_resp == RESP_OKAY_CODE && id_value == `PG_ID_VALUE,
              $sformatf("host read in the first cycle after reset: 0x%08h, answer %0d", id_value, id_resp));
      end
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    window_base = 32'h0;
    clear_observed();
    u_mem.clear_log();
    wait fork;
    u_host.max_delay = delay;

    // reset while the programs run, with no boot after it; the STATE reads wait in reset, so the
    // first is presented in the first cycle after release
    wait_boot_done(ok);
    if (!ok) return;
    start = pg_tb_pkg::cycle;
    while (u_mem.write_log.size() < 20 && pg_tb_pkg::cycle - start < 100000) @(posedge clk);
    check(u_mem.write_log.size() >= 20, "programs made no external writes to reset under");
    note($sformatf("main reset while running with boot_auto low, %0d external writes seen", u_mem.write_log.size()));
    @(posedge clk);
    rst_n <= 1'b0;
    boot_auto <= 1'b0;
    @(posedge clk);
    u_host.max_delay = 0;
    window_base = 32'h0;
    fork
      expect_startup_states("after a reset under traffic");
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    clear_observed();
    u_mem.clear_log();
    wait fork;
    u_host.max_delay = delay;
    boot_auto <= 1'b1;

    // boot again from the host
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    reg_write(`PG_REG_CTRL, 32'h2);

    // reset while the programs run and store to external memory; the TAP holds BYPASS across it
    wait_boot_done(ok);
    if (!ok) return;
    start = pg_tb_pkg::cycle;
    while (u_mem.write_log.size() < 20 && pg_tb_pkg::cycle - start < 100000) @(posedge clk);
    check(u_mem.write_log.size() >= 20, "programs made no external writes to reset under");
    u_jtag.reset_by_tms();
    u_jtag.shift_ir(IR_BYPASS, captured);
    note($sformatf("main reset while running, %0d external writes seen", u_mem.write_log.size()));
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    u_host.max_delay = 0;
    window_base = 32'h0;
    fork
      begin
        bit [31:0] word;
        bit [1:0] word_resp;
        window_read(`PG_ADDR_DTCM_BASE + 'h200, word, word_resp);
        check(word_resp == RESP_OKAY_CODE && word == 32'h0,
              $sformatf("data TCM read in the first cycle after reset: 0x%08h, answer %0d", word, word_resp));
      end
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    clear_observed();
    u_mem.clear_log();
    wait fork;
    u_host.max_delay = delay;
    expect_bypass("BYPASS across a main reset under traffic");

    // the last boot runs to the end and is compared
    model.boot_from_table(TABLE_ADDR);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;

    // TAP resets in mid-shift while the cores run, each followed at once by a full IDCODE shift
    u_jtag.reset_by_tms();
    u_jtag.shift_dr_partial(64'h0, 13, out);
    u_jtag.pulse_trst();
    u_jtag.clock_tms(1'b0);
    expect_idcode("jtag_trst_n in the middle of an IDCODE shift");
    u_jtag.shift_dr_partial(64'h0, 7, out);
    u_jtag.reset_by_tms();
    expect_idcode("five TMS cycles in the middle of an IDCODE shift");

    wait_tasks_ended(expected_tasks_ended(), ok);
    if (ok) compare_all();
  endtask
