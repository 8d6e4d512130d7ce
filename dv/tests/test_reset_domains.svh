  // Each reset alone while the cores store to external memory and the host reads and writes
  // registers: a Test-Logic-Reset through jtag_tms during a debug read, jtag_trst_n during a
  // debug write, and rst_n during a host write and an IDCODE shift. Each is followed by an
  // access in the first cycle after it ends. The cases that test_reset, jtag_reset_debug_access
  // and debug_rst_n already cover are not repeated.

  localparam bit [31:0] DOMAIN_READ_ADDR = SCRATCH_AREA + 32'hF00;
  localparam bit [31:0] DOMAIN_WRITE_ADDR = SCRATCH_AREA + 32'hF40;

  bit domain_host_stop;
  int domain_host_accesses;
  bit domain_ready_any[3];
  bit domain_accepted[3];
  int domain_release_edge;

  // the ready signals of the host port at the first edges after rst_n is released. Requests
  // made during the reset are presented from the first cycle after release, so both ready
  // signals must be low at the first edge and take the requests at the second
  always @(posedge clk) begin
    if (rst_n !== 1'b1) domain_release_edge = 0;
    else if (domain_release_edge < 3) begin
      domain_ready_any[domain_release_edge] = axil_awready === 1'b1 || axil_arready === 1'b1;
      domain_accepted[domain_release_edge] = axil_awvalid === 1'b1 && axil_awready === 1'b1 &&
                                             axil_arvalid === 1'b1 && axil_arready === 1'b1;
      domain_release_edge++;
    end
  end

  // a long loop that stores to external memory on every pass
  function automatic pg_program build_domain_task(int core, int passes);
    pg_program prog;
    prog = new(views[core]);
    prog.init_state();
    prog.load_constant(1, SCRATCH_AREA + SCRATCH_STRIDE * core);
    void'(prog.add2(enc_movi(2, 1000 * core), enc_movi(4, 'h200)));
    void'(prog.add1(enc_loop(0, passes, 4)));
    prog.nops(2);
    void'(prog.add1(enc_addi(2, 2, 1)));
    void'(prog.add2(enc_stw(2, 1, 0), enc_stw(2, 4, 0)));
    void'(prog.add1(enc_ldw(3, 1, 0)));
    void'(prog.add1(enc_add(5, 3, 2)));
    prog.nops(4);
    prog.finish();
    return prog;
  endfunction

  // host traffic beside the resets: ID reads and WATCHDOG_LIMIT writes read back, which no
  // boot uses while they run
  task automatic domain_host_traffic();
    bit [31:0] value;
    bit [1:0] resp;
    domain_host_accesses = 0;
    while (!domain_host_stop) begin
      bit [31:0] pattern;
      pattern = 32'h0001_0000 + 32'(domain_host_accesses);
      u_host.read32(`PG_REG_ID, value, resp);
      check(resp == RESP_OKAY_CODE && value == `PG_ID_VALUE,
            $sformatf("host ID read beside a TAP reset: 0x%08h, answer %0d", value, resp));
      u_host.write32(`PG_REG_WATCHDOG_LIMIT, pattern, resp);
      check(resp == RESP_OKAY_CODE, $sformatf("host WATCHDOG_LIMIT write beside a TAP reset answered %0d", resp));
      u_host.read32(`PG_REG_WATCHDOG_LIMIT, value, resp);
      check(resp == RESP_OKAY_CODE && value == pattern,
            $sformatf("host WATCHDOG_LIMIT read beside a TAP reset: 0x%08h, answer %0d, written 0x%08h", value, resp,
                      pattern));
      domain_host_accesses++;
    end
  endtask

  task automatic domain_boot(int passes);
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) images[core].take(build_domain_task(core, passes));
    u_mem.set_backpressure(70);
    u_mem.set_latency(2, 10);
    boot_cluster(BOOT_FETCH);
  endtask

  task automatic domain_wait_traffic(int writes, string what);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    while (u_mem.write_log.size() < writes && pg_tb_pkg::cycle - start < 200000) @(posedge clk);
    check(u_mem.write_log.size() >= writes, $sformatf("%s: only %0d external writes to reset under", what,
                                                      u_mem.write_log.size()));
  endtask

  // NOP scans until the capture is not BUSY
  task automatic domain_poll(output dbg_capture_t captured, output int busy_scans);
    busy_scans = 0;
    for (int polls = 0; polls < DBG_POLLS; polls++) begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      if (captured.status != `PG_DBG_BUSY) break;
      busy_scans++;
    end
  endtask

  task automatic test_reset_domains();
    bit ok;
    bit [31:0] value;
    bit [63:0] out;
    dbg_capture_t captured;
    int busy_scans;
    int delay;
    longint unsigned start;
    watchdog_limit = 2_000_000;

    // the cores run and store to external memory while the host works beside the TAP
    domain_boot(1500);
    ext_write32(DOMAIN_READ_ADDR, 32'hC0DE_0001);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    dbg_open(ok);
    if (!ok) return;
    domain_wait_traffic(20, "TAP resets");
    domain_host_stop = 0;
    fork
      domain_host_traffic();
    join_none

    // Test-Logic-Reset through TMS while a debug read waits for its data: nothing is aborted,
    // and the next scan of DEBUG captures the read's result
    u_mem.set_slow_line_once(DOMAIN_READ_ADDR, 3000);
    dbg_scan(`PG_DBG_OP_MEM_READ, DOMAIN_READ_ADDR, 32'h0, captured);
    check(captured.status != `PG_DBG_BUSY, "MEM_READ before the TMS reset not taken");
    start = pg_tb_pkg::cycle;
    while (u_mem.slow_accepted == 0 && pg_tb_pkg::cycle - start < 5000) @(posedge clk);
    check(u_mem.slow_accepted != 0, "the debug read did not reach the AXI4 manager");
    u_jtag.reset_by_tms();
    expect_idcode("a Test-Logic-Reset through TMS during a debug read");
    check(u_mem.slow_answered == 0, "the debug read was answered before the TMS reset ended");
    dbg_select();
    domain_poll(captured, busy_scans);
    check(captured.status == `PG_DBG_OK && captured.op == `PG_DBG_OP_MEM_READ && captured.result == 32'hC0DE_0001,
          $sformatf("first capture after the TMS reset: STATUS %0d OP %0d RESULT 0x%08h, expected the read's word",
                    captured.status, captured.op, captured.result));
    check(busy_scans > 0, "no BUSY capture after the TMS reset while the debug read was still running");
    note($sformatf("TMS reset: %0d BUSY captures before the read's result", busy_scans));

    // jtag_trst_n while a debug write waits for its response: the write lands, the captures
    // stay BUSY until its response is dropped, and a shift in the first TCK cycle after the
    // reset reads IDCODE
    u_mem.set_slow_write_once(DOMAIN_WRITE_ADDR, 3000);
    dbg_scan(`PG_DBG_OP_MEM_WRITE, DOMAIN_WRITE_ADDR, 32'hC0DE_0002, captured);
    check(captured.status != `PG_DBG_BUSY, "MEM_WRITE before the TAP reset not taken");
    start = pg_tb_pkg::cycle;
    while (u_mem.slow_write_accepted == 0 && pg_tb_pkg::cycle - start < 5000) @(posedge clk);
    check(u_mem.slow_write_accepted != 0, "the debug write did not reach external memory");
    void'(model.debug_mem_write(DOMAIN_WRITE_ADDR, 32'hC0DE_0002));
    u_jtag.pulse_trst();
    u_jtag.clock_tms(1'b0);
    expect_idcode("jtag_trst_n during a debug write");
    dbg_select();
    domain_poll(captured, busy_scans);
    check(u_mem.slow_write_answered != 0 &&
          u_mem.slow_write_answered < dbg_last_capture_cycle + longint'(4 * u_jtag.half() / 2.5ns),
          $sformatf("capture at cycle %0d not BUSY while the write's response was owed (answered at %0d)",
                    dbg_last_capture_cycle, u_mem.slow_write_answered));
    check(busy_scans > 0, "no BUSY capture after the TAP reset while the debug write's response was owed");
    check(captured.status == `PG_DBG_OK && captured.op == `PG_DBG_OP_NOP && captured.result == 32'h0,
          $sformatf("first capture after the TAP reset: STATUS %0d OP %0d RESULT 0x%08h, expected OK, OP 0 and zero",
                    captured.status, captured.op, captured.result));
    check(u_mem.read32(DOMAIN_WRITE_ADDR) == 32'hC0DE_0002,
          $sformatf("the debug write offered before the TAP reset left 0x%08h", u_mem.read32(DOMAIN_WRITE_ADDR)));

    // the cores ran through both TAP resets undisturbed
    reg_read(`PG_REG_STATUS, value);
    check(value[15:8] == 8'h0, $sformatf("STATUS 0x%08h: tasks ended before the TAP resets were done", value));
    domain_host_stop = 1;
    wait fork;
    reg_write(`PG_REG_WATCHDOG_LIMIT, 32'h0000_4000);
    check(domain_host_accesses > 0, "no host access beside the TAP resets");
    note($sformatf("%0d host access rounds beside the TAP resets", domain_host_accesses));
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    compare_all();

    // rst_n alone while the cores store, a host write is under way and an IDCODE shift runs
    setup_environment();
    u_mem.clear_memory();
    domain_boot(1500);
    wait_boot_done(ok);
    if (!ok) return;
    domain_wait_traffic(20, "main reset");
    u_jtag.reset_by_tms();
    delay = u_host.max_delay;
    u_host.max_delay = 0;

    // a host window write to external memory waits for its slow response
    set_window(SCRATCH_AREA);
    u_mem.set_slow_write_once(SCRATCH_AREA + 32'hF80, 3000);
    fork
      begin
        bit [1:0] resp;
        u_host.write32(`PG_HOST_WIN_BASE + 32'hF80, 32'hC0DE_0003, resp);
      end
    join_none
    start = pg_tb_pkg::cycle;
    while (u_mem.slow_write_accepted == 0 && pg_tb_pkg::cycle - start < 5000) @(posedge clk);
    check(u_mem.slow_write_accepted != 0, "the host window write did not reach external memory");
    fork
      begin
        bit [63:0] shifted;
        u_jtag.shift_dr(64'h0, 32, shifted);
        check(shifted[31:0] == `PG_IDCODE, $sformatf("IDCODE shifted across a main reset: 0x%08h", shifted[31:0]));
      end
    join_none
    repeat (40) @(posedge clk);
    note("main reset with a host write, external writes and a TAP shift under way");
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);

    // requests made during the reset are presented in the first cycle after release
    fork
      begin
        bit [1:0] resp;
        u_host.write32(`PG_REG_WIN_BASE, 32'h1234_0000, resp);
        check(resp == RESP_OKAY_CODE, $sformatf("host write in the first cycle after reset answered %0d", resp));
      end
      begin
        bit [31:0] id;
        bit [1:0] resp;
        u_host.read32(`PG_REG_ID, id, resp);
        check(resp == RESP_OKAY_CODE && id == `PG_ID_VALUE,
              $sformatf("host read in the first cycle after reset: 0x%08h, answer %0d", id, resp));
      end
    join_none
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    clear_observed();
    u_mem.clear_log();
    wait fork;
    u_host.max_delay = delay;
    check(!domain_ready_any[0], "host port ready in the first cycle after reset");
    check(domain_accepted[1], "host requests of the first cycle after reset not accepted in the second");
    reg_read(`PG_REG_WIN_BASE, value);
    check(value == 32'h1234_0000, $sformatf("WIN_BASE 0x%08h after the first-cycle write", value));
    window_base = 32'h1234_0000;
    expect_idcode("the shift across the main reset");

    // the next boot runs to the end
    setup_environment();
    u_mem.clear_memory();
    domain_boot(300);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (ok) compare_all();
  endtask
