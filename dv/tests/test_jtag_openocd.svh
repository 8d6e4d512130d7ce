  localparam int OPENOCD_REG = 7;
  localparam bit [31:0] OPENOCD_MEM_ADDR = SCRATCH_AREA + 32'h0000_0800;
  localparam int OPENOCD_IDLE_LIMIT_MS = 120000;

  // constants into r3 and r4 and their sum into r7; cores 0 and 1 then count in r8 until
  // halted, the others halt
  function automatic pg_program build_openocd_program(int core, bit [31:0] first, bit [31:0] second);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    prog = new(views[core]);
    regs = '{3, 4};
    values = '{first, second};
    prog.load_constants(regs, values);
    void'(prog.add2(enc_add(OPENOCD_REG, 3, 4), enc_movi(8, 0)));
    if (core < 2) begin
      void'(prog.add2(enc_br(0), enc_addi(8, 8, 1)));
      prog.nops(2);
    end
    prog.finish();
    return prog;
  endfunction

  // OpenOCD's lines are compared by the run script with the expected lines written at the end
  task automatic test_jtag_openocd();
    string settings_path;
    string expected_path;
    string settings;
    int port;
    int file;
    bit ok;
    bit quit_seen;
    bit [31:0] state;
    bit [31:0] word;
    bit [31:0] stored;
    bit [31:0] expected_reg;
    bit [31:0] pattern;
    bit [7:0] halted_mask;
    pg_rng rng;

    if (!$value$plusargs("OPENOCD_SETTINGS=%s", settings_path) ||
        !$value$plusargs("OPENOCD_EXPECTED=%s", expected_path)) begin
      fail("jtag_openocd needs +OPENOCD_SETTINGS and +OPENOCD_EXPECTED, which its make target gives");
      return;
    end
    if (!$value$plusargs("JTAG_PORT=%d", port)) port = 0;
    watchdog_limit = 4000000;

    halted_mask = '0;
    rng = new(test_seed);
    u_mem.set_backpressure(70);
    u_mem.set_latency(2, 10);
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] first;
      bit [31:0] second;
      first = rng.next();
      second = rng.next();
      images[core].take(build_openocd_program(core, first, second));
    end
    word = rng.next();
    pattern = rng.next();
    ext_write32(OPENOCD_MEM_ADDR, ~word);

    boot_cluster(BOOT_STRAP);
    void'(model.run(4000 * NUM_CORES));
    for (int core = 0; core < NUM_CORES; core++) begin
      check(model.running[core] == (core < 2) && !model.inexact[core],
            $sformatf("model: core %0d running %0d, expected %0d", core, model.running[core], core < 2));
      if (!model.running[core]) halted_mask[core] = 1'b1;
    end
    expected_reg = model.regs(0, OPENOCD_REG);
    wait_boot_done(ok);
    if (!ok) return;
    if (expected_tasks_ended() != 0) begin
      wait_tasks_ended(expected_tasks_ended(), ok);
      if (!ok) return;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(core_reg(core, `PG_CORE_STATE), state);
      check(state[5] == halted_mask[core] && state[4] == !halted_mask[core],
            $sformatf("core %0d STATE 0x%02h before OpenOCD, expected %s", core, state,
                      halted_mask[core] ? "halted" : "running"));
    end
    halted_mask[0] = 1'b1;

    settings = $sformatf("set pg_bypass_pattern 0x%08h\n", pattern);
    settings = {settings, $sformatf("set pg_core 0\nset pg_reg_space 0\nset pg_reg_index %0d\n", OPENOCD_REG)};
    settings = {settings, $sformatf("set pg_mem_addr 0x%08h\nset pg_mem_word 0x%08h\n", OPENOCD_MEM_ADDR, word)};
    u_jtag.serve_remote(port, settings_path, settings, OPENOCD_IDLE_LIMIT_MS, quit_seen);
    check(quit_seen, "OpenOCD did not end its session with a quit command");

    // the state that OpenOCD left
    stored = u_mem.read32(OPENOCD_MEM_ADDR);
    check(stored == word, $sformatf("memory model holds 0x%08h at 0x%08h, OpenOCD wrote 0x%08h", stored,
                                    OPENOCD_MEM_ADDR, word));
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(core_reg(core, `PG_CORE_STATE), state);
      check(state[5] == halted_mask[core] && state[4] == !halted_mask[core],
            $sformatf("core %0d STATE 0x%02h after HALT of core 0, expected %s", core, state,
                      halted_mask[core] ? "halted" : "running"));
    end

    // lines OpenOCD must print, in order
    file = $fopen(expected_path, "w");
    if (file == 0) begin
      fail($sformatf("cannot write %s", expected_path));
      return;
    end
    $fdisplay(file, "pg idcode 0x%08h", JTAG_IDCODE);
    $fdisplay(file, "pg bypass 0x%08h 0x%08h", pattern, {pattern[30:0], 1'b0});
    $fdisplay(file, "pg halt ok");
    $fdisplay(file, "pg halted 0x%02h", halted_mask);
    $fdisplay(file, "pg mem_write 0x%08h 0x%08h ok", OPENOCD_MEM_ADDR, stored);
    $fdisplay(file, "pg mem_read 0x%08h 0x%08h ok", OPENOCD_MEM_ADDR, stored);
    $fdisplay(file, "pg reg 0 0 %0d 0x%08h ok", OPENOCD_REG, expected_reg);
    $fclose(file);
  endtask
