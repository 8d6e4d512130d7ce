  // Debug RESUME, STEP, REG_READ and REG_WRITE through the TAP while a self-test or rebinding that
  // the host started through REPAIR_CTRL runs on a halted core. The program halts after bundle 2 and
  // sets its own registers only after that HALT, so the words it stores after the RESUME that follows
  // the run show whether any refused command moved the core or changed its registers.
  localparam int OVER_HOST_FIRST_HALT = 2;
  localparam int OVER_HOST_FIRST_STORE = 5;
  localparam int OVER_HOST_STORES = 24;
  localparam int OVER_HOST_LAST_HALT = OVER_HOST_FIRST_STORE + OVER_HOST_STORES;
  localparam int OVER_HOST_BASE_REG = 10;
  localparam int OVER_HOST_VALUE_REG = 11;
  localparam int OVER_HOST_BASE = 'h3000;
  localparam int OVER_HOST_OFFSET = 'h100;
  localparam int OVER_HOST_VALUE = 'h5A00;
  localparam int OVER_HOST_LAST_DELAY = 6000;
  // a refused command takes two scans and the host reads around it, about 900 cycles
  localparam int OVER_HOST_MARGIN = 1500;
  localparam int OVER_HOST_SPACING = 1000;
  localparam int OVER_HOST_RUN_LIMIT = 200000;
  localparam bit [31:0] OVER_HOST_CHAIN = SCRATCH_AREA + 32'h3_8000;
  localparam bit [3:0] OVER_HOST_SELFTEST_DONE = 4'b0010;
  localparam bit [3:0] OVER_HOST_REBIND_DONE = 4'b0100;

  localparam int OVER_HOST_RESUME = 0;
  localparam int OVER_HOST_STEP = 1;
  localparam int OVER_HOST_REG_READ = 2;
  localparam int OVER_HOST_REG_WRITE = 3;
  localparam int OVER_HOST_COMMANDS = 4;

  pg_program over_host_prog;
  longint unsigned over_host_start;

  function automatic pg_program over_host_program(int core);
    pg_program prog;
    prog = new(views[core]);
    void'(prog.add1(enc_movi(OVER_HOST_VALUE_REG, 'h1234)));
    prog.nops(1);
    void'(prog.add1(enc_halt()));
    void'(prog.add2(enc_movi(OVER_HOST_BASE_REG, OVER_HOST_BASE), enc_movi(OVER_HOST_VALUE_REG, OVER_HOST_VALUE)));
    prog.nops(1);
    for (int store = 0; store < OVER_HOST_STORES; store++)
      void'(prog.add2(enc_stw(OVER_HOST_VALUE_REG, OVER_HOST_BASE_REG, OVER_HOST_OFFSET + 4 * store),
                      enc_addi(OVER_HOST_VALUE_REG, OVER_HOST_VALUE_REG, 1)));
    prog.finish();
    return prog;
  endfunction

  function automatic string over_host_name(int command);
    case (command)
      OVER_HOST_RESUME: return "RESUME";
      OVER_HOST_STEP: return "STEP";
      OVER_HOST_REG_READ: return "REG_READ of PC";
      default: return $sformatf("REG_WRITE of PC to %0d", OVER_HOST_LAST_HALT);
    endcase
  endfunction

  function automatic string over_host_status_name(bit [1:0] status);
    case (status)
      `PG_DBG_OK: return "OK";
      `PG_DBG_ERROR: return "ERROR";
      `PG_DBG_BUSY: return "BUSY";
      default: return "2";
    endcase
  endfunction

  // the image into core's program TCM by its own transfer controller, with the host's rights
  task automatic over_host_load(int core, bundle_t image[$], output bit ok);
    bit [31:0] source;
    bit [31:0] chain;
    bit [31:0] status;
    longint unsigned start;
    source = PROG_AREA + PROG_STRIDE * core;
    chain = OVER_HOST_CHAIN + 32'h100 * core;
    foreach (image[index])
      for (int slot = 0; slot < 8; slot++)
        ext_write32(source + 32'(32 * index + 4 * slot), (slot < NUM_UNITS) ? image[index][32*slot+:32] : 32'h0);
    ext_write32(chain, source);
    ext_write32(chain + 4, `PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT));
    ext_write32(chain + 8, 32'(32 * image.size()));
    ext_write32(chain + 12, 32'h0);
    reg_write(xfer_reg(core, `PG_XFER_DESC), chain);
    reg_write(xfer_reg(core, `PG_XFER_CTRL), 32'h1);
    start = pg_tb_pkg::cycle;
    status = '0;
    while (!status[1] && !status[2] && pg_tb_pkg::cycle - start < 100000) begin
      repeat (16) @(posedge clk);
      reg_read(xfer_reg(core, `PG_XFER_STATUS), status);
    end
    ok = status[3:0] == 4'b0010;
    check(ok, $sformatf("core %0d program load of %0d bundles: XFER STATUS 0x%02h, expected DONE alone", core,
                        image.size(), status));
    model.load_program(core, image);
  endtask

  // debug STATUS of a core halted in state halted at the given PC, halt reason 0
  task automatic over_host_check_halt(int core, int pc, string what, output bit ok);
    bit [31:0] result;
    bit [1:0] status;
    dbg_run(`PG_DBG_OP_STATUS, dbg_core_addr(core), 32'h0, status, result);
    ok = status == `PG_DBG_OK && result[9:0] == 10'(pc) && result[19:16] == `PG_ST_HALTED && !result[20] &&
         result[21] && result[23:22] == 2'd0;
    check(ok, $sformatf("%s: debug STATUS %s, RESULT 0x%08h (PC %0d, state %0d, running %0d, halted %0d, reason %0d), expected PC %0d in state halted (9), reason 0",
                        what, over_host_status_name(status), result, result[9:0], result[19:16], result[20], result[21],
                        result[23:22], pc));
  endtask

  // reset, the program loaded, START at ENTRY 0 and the HALT of bundle 2
  task automatic over_host_prepare(int core, int length, string what, output bit ok);
    bundle_t image[$];
    bit [31:0] state;
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned start;
    int issued;
    repair_setup();
    over_host_prog = over_host_program(core);
    check(over_host_prog.size() == OVER_HOST_LAST_HALT + 3,
          $sformatf("test program of core %0d has %0d bundles, expected %0d", core, over_host_prog.size(),
                    OVER_HOST_LAST_HALT + 3));
    foreach (over_host_prog.bundles[index]) begin
      string reason;
      reason = model.check_bundle(core, over_host_prog.bundles[index]);
      if (reason != "")
        fail($sformatf("test program of core %0d, bundle %0d is illegal (%s): %s", core, index, reason,
                       disasm_bundle(over_host_prog.bundles[index], NUM_UNITS)));
    end
    image = over_host_prog.bundles;
    while (image.size() < length) image.push_back('0);

    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.debug_reset();
    window_read(`PG_ADDR_DTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT) + 32'h10, value, resp);
    check(resp == RESP_OKAY_CODE && value == 32'h0,
          $sformatf("core %0d data TCM read after its initialisation: 0x%08h, response %0d", core, value, resp));
    over_host_load(core, image, ok);
    if (!ok) return;

    reg_write(core_reg(core, `PG_CORE_ENTRY), 32'h0);
    model.reg_write32(int'(core_reg(core, `PG_CORE_ENTRY)), 32'h0);
    reg_write(core_reg(core, `PG_CORE_CTRL), 32'h1);
    model.debug_start(core);
    model.fw_core_halted[core] = 1'b0;
    start = pg_tb_pkg::cycle;
    state = '0;
    while (!(state[5] && state[3:0] == `PG_ST_HALTED) && pg_tb_pkg::cycle - start < 20000)
      reg_read(core_reg(core, `PG_CORE_STATE), state);
    ok = state == 32'h29;
    check(ok, $sformatf("%s: core %0d STATE 0x%02h after START, expected 0x29", what, core, state));
    if (!ok) return;
    issued = sync_model(core, 0, what);
    model_halted(core);
    model.fw_core_halted[core] = 1'b1;
    check(issued == OVER_HOST_FIRST_HALT + 1 && model.pc[core] == OVER_HOST_FIRST_HALT + 1,
          $sformatf("%s: %0d bundles issued by START, the model halted at %0d, expected 3 bundles and PC 3", what,
                    issued, model.pc[core]));
    // the probe starts afresh, so the NOP of dbg_open captures no command of an earlier set-up
    u_jtag.reset_by_trst();
    dbg_open(ok);
    if (!ok) return;
    over_host_check_halt(core, OVER_HOST_FIRST_HALT + 1, {what, ", after the first HALT"}, ok);
  endtask

  // REPAIR_CTRL of core, with BUSY seen right after it
  task automatic over_host_start_run(int core, bit rebind, int rebind_length, string what, output bit ok);
    bit [31:0] status;
    if (rebind) reg_write(repair_reg(core, `PG_REP_REBIND_LEN), 32'(rebind_length));
    reg_write(repair_reg(core, `PG_REP_REPAIR_CTRL), rebind ? 32'h2 : 32'h1);
    over_host_start = pg_tb_pkg::cycle;
    reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), status);
    ok = status[0];
    check(ok, $sformatf("%s: REPAIR_STATUS 0x%0h right after REPAIR_CTRL, expected BUSY", what, status));
  endtask

  // the end of the run, its result flag alone, and for a self-test the empty fault map
  task automatic over_host_wait_end(int core, bit rebind, string what, output bit ok, output int duration);
    bit [31:0] status;
    bit [3:0] expected;
    status = 32'h1;
    while (status[0] && pg_tb_pkg::cycle - over_host_start < OVER_HOST_RUN_LIMIT) begin
      repeat (8) @(posedge clk);
      reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), status);
    end
    duration = int'(pg_tb_pkg::cycle - over_host_start);
    expected = rebind ? OVER_HOST_REBIND_DONE : OVER_HOST_SELFTEST_DONE;
    ok = status[3:0] == expected;
    check(ok, $sformatf("%s: REPAIR_STATUS 0x%0h %0d cycles after REPAIR_CTRL, expected 0x%0h (%s alone)", what,
                        status, duration, expected, rebind ? "REBIND_DONE" : "SELFTEST_DONE"));
    if (!rebind) check_diagnosis(core);
  endtask

  function automatic void over_host_command(int core, int command, output bit [3:0] op, output bit [31:0] addr,
                                            output bit [31:0] data);
    data = 32'h0;
    case (command)
      OVER_HOST_RESUME: begin
        op = `PG_DBG_OP_RESUME;
        addr = dbg_core_addr(core);
      end
      OVER_HOST_STEP: begin
        op = `PG_DBG_OP_STEP;
        addr = dbg_core_addr(core);
      end
      OVER_HOST_REG_READ: begin
        op = `PG_DBG_OP_REG_READ;
        addr = dbg_reg_addr(core, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC);
      end
      default: begin
        op = `PG_DBG_OP_REG_WRITE;
        addr = dbg_reg_addr(core, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC);
        data = 32'(OVER_HOST_LAST_HALT);
      end
    endcase
  endfunction

  // One run with a command at each delay point, the commands rotated from run to run, and
  // REPAIR_STATUS read just before and after each. BUSY lasts without a break from REPAIR_CTRL
  // to the end of the run, so BUSY at both reads places the command's start (its Update-DR)
  // inside the run. A command that is not refused leaves the core in a state that the later
  // cases of the run do not expect, so the first failure of a run is the one to read.
  task automatic over_host_run(int core, bit rebind, int rebind_length, int run_length, int rotation, int points[$],
                               ref int reached[OVER_HOST_COMMANDS], output bit intact);
    bit [31:0] busy_before;
    bit [31:0] busy_after;
    bit [31:0] result;
    bit [31:0] addr;
    bit [31:0] data;
    bit [3:0] op;
    bit [1:0] status;
    bit ok;
    bit refused;
    bit halted_ok;
    int duration;
    int issued;
    string run_name;
    string what;
    string cases;
    run_name = $sformatf("core %0d, %s %0d", core, rebind ? "rebinding" : "self-test", rotation + 1);
    intact = 1'b0;
    over_host_start_run(core, rebind, rebind_length, run_name, ok);
    if (!ok) return;
    refused = 1'b1;
    cases = "";
    foreach (points[index]) begin
      int command;
      int delay;
      bit within_run;
      command = (index + rotation) % OVER_HOST_COMMANDS;
      over_host_command(core, command, op, addr, data);
      while (pg_tb_pkg::cycle < over_host_start + longint'(points[index])) @(posedge clk);
      delay = int'(pg_tb_pkg::cycle - over_host_start);
      what = $sformatf("core %0d, %s %0d cycles into the %s", core, over_host_name(command), delay,
                       rebind ? "rebinding" : "self-test");
      reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), busy_before);
      dbg_run(op, addr, data, status, result);
      reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), busy_after);
      within_run = busy_before[0] && busy_after[0];
      check(within_run, $sformatf("%s: REPAIR_STATUS 0x%0h before and 0x%0h after the command, which ended with STATUS %s, expected BUSY at both in a run that lasts %0d cycles alone: case not reached",
                                  what, busy_before, busy_after, over_host_status_name(status), run_length));
      if (within_run) begin
        reached[command]++;
        check(status == `PG_DBG_ERROR, $sformatf("%s: ended with STATUS %s (%0d), RESULT 0x%08h, expected ERROR (1)",
                                                 what, over_host_status_name(status), status, result));
      end
      if (!within_run || status != `PG_DBG_ERROR) refused = 1'b0;
      cases = {cases, $sformatf("%s%s at %0d %s", (index > 0) ? ", " : "", over_host_name(command), delay,
                                over_host_status_name(status))};
    end
    note($sformatf("%s: %s", run_name, cases));

    over_host_wait_end(core, rebind, run_name, ok, duration);
    issued = sync_model(core, 0, run_name);
    check(issued == 0, $sformatf("%s: %0d bundles issued by the end of the run, expected none", run_name, issued));
    over_host_check_halt(core, OVER_HOST_FIRST_HALT + 1, {run_name, ", after the run"}, halted_ok);
    if (halted_ok) begin
      dbg_run(`PG_DBG_OP_REG_READ, dbg_reg_addr(core, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC), 32'h0, status, result);
      halted_ok = status == `PG_DBG_OK && result == 32'(OVER_HOST_FIRST_HALT + 1);
      check(halted_ok, $sformatf("%s: REG_READ of PC after the run ended with STATUS %s, RESULT %0d, expected OK and 3",
                                 run_name, over_host_status_name(status), result));
    end
    intact = refused && ok && halted_ok && issued == 0;
  endtask

  // the rebinding with an empty map rewrote the program unchanged and marked nothing
  task automatic over_host_check_image(int core);
    bit [31:0] ptcm;
    bit [31:0] value;
    bit [1:0] resp;
    int wrong;
    ptcm = `PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT);
    wrong = 0;
    foreach (over_host_prog.bundles[index]) begin
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        window_read(ptcm + 32'(32 * index + 4 * slot), value, resp);
        if (resp != RESP_OKAY_CODE || value != over_host_prog.bundles[index][32*slot+:32]) begin
          if (wrong == 0)
            fail($sformatf("core %0d program TCM bundle %0d slot %0d after the rebindings: 0x%08h, response %0d, expected 0x%08h",
                           core, index, slot, value, resp, over_host_prog.bundles[index][32*slot+:32]));
          wrong++;
        end
      end
      window_read(ptcm + `PG_MARK_OFFSET + 32'(4 * index), value, resp);
      if (resp != RESP_OKAY_CODE || value != 32'h0) begin
        if (wrong == 0)
          fail($sformatf("core %0d fallback mark of bundle %0d after the rebindings: 0x%08h, response %0d, expected 0",
                         core, index, value, resp));
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("core %0d: %0d program TCM words or marks of bundles 0 to %0d changed by the rebindings",
                                core, wrong, over_host_prog.size() - 1));
  endtask

  // RESUME after the last run: the program runs from PC 3 to its second HALT and stores its words
  task automatic over_host_finish(int core, bit rebind);
    bit [31:0] dtcm;
    bit [31:0] value;
    bit [31:0] state;
    bit [1:0] resp;
    bit ok;
    int issued;
    string what;
    what = $sformatf("core %0d, RESUME after the %s", core, rebind ? "rebindings" : "self-tests");
    dtcm = `PG_ADDR_DTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT);
    if (rebind) over_host_check_image(core);
    for (int store = 0; store < OVER_HOST_STORES; store++) begin
      window_read(dtcm + 32'(OVER_HOST_BASE + OVER_HOST_OFFSET + 4 * store), value, resp);
      check(resp == RESP_OKAY_CODE && value == 32'h0,
            $sformatf("%s: data TCM 0x%04h reads 0x%08h, response %0d before the RESUME, expected 0", what,
                      OVER_HOST_BASE + OVER_HOST_OFFSET + 4 * store, value, resp));
    end

    dbg_expect_ok(`PG_DBG_OP_RESUME, dbg_core_addr(core), 32'h0, what);
    model.debug_resume(core);
    model.fw_core_halted[core] = 1'b0;
    dbg_wait_halted(core, what, ok);
    if (!ok) return;
    issued = sync_model(core, 1, what);
    model_halted(core);
    model.fw_core_halted[core] = 1'b1;
    check(issued == OVER_HOST_LAST_HALT - OVER_HOST_FIRST_HALT && model.pc[core] == OVER_HOST_LAST_HALT + 1,
          $sformatf("%s: %0d bundles issued, the model at PC %0d, expected %0d bundles from PC 3 to PC %0d", what,
                    issued, model.pc[core], OVER_HOST_LAST_HALT - OVER_HOST_FIRST_HALT, OVER_HOST_LAST_HALT + 1));
    over_host_check_halt(core, OVER_HOST_LAST_HALT + 1, what, ok);
    reg_read(core_reg(core, `PG_CORE_STATE), state);
    check(state == 32'h29, $sformatf("%s: core %0d STATE 0x%02h at the end, expected 0x29", what, core, state));

    for (int store = 0; store < OVER_HOST_STORES; store++) begin
      int offset;
      offset = OVER_HOST_BASE + OVER_HOST_OFFSET + 4 * store;
      window_read(dtcm + 32'(offset), value, resp);
      check(resp == RESP_OKAY_CODE && value == 32'(OVER_HOST_VALUE + store) && value == model.dtcm_read32(core, offset),
            $sformatf("%s: data TCM 0x%04h reads 0x%08h, response %0d, expected 0x%08h (model 0x%08h)", what, offset,
                      value, resp, OVER_HOST_VALUE + store, model.dtcm_read32(core, offset)));
    end
    dbg_compare_register(core, `PG_DBG_SPACE_GPR, OVER_HOST_BASE_REG, {what, ", r10"});
    dbg_compare_register(core, `PG_DBG_SPACE_GPR, OVER_HOST_VALUE_REG, {what, ", r11"});
  endtask

  // a sweep of the four commands over delays from 50 cycles into the run up to 6,000 or the
  // measured run length less the margin, on core 0 and on the last core
  task automatic over_host_sweep(bit rebind);
    int cores[$];
    int length;
    cores.push_back(0);
    if (NUM_CORES > 1) cores.push_back(NUM_CORES - 1);
    length = rebind ? PTCM_DEPTH : 0;
    foreach (cores[entry]) begin
      int core;
      int duration;
      int limit;
      int points[$];
      int reached[OVER_HOST_COMMANDS];
      bit ok;
      string what;
      core = cores[entry];
      what = $sformatf("core %0d, %s alone", core, rebind ? "rebinding" : "self-test");
      over_host_prepare(core, length, what, ok);
      if (!ok) return;

      // the run alone places the points
      over_host_start_run(core, rebind, length, what, ok);
      if (!ok) return;
      over_host_wait_end(core, rebind, what, ok, duration);
      if (!ok) return;
      over_host_check_halt(core, OVER_HOST_FIRST_HALT + 1, what, ok);
      if (!ok) return;
      note($sformatf("%s: BUSY for about %0d cycles", what, duration));
      limit = duration - OVER_HOST_MARGIN;
      if (limit > OVER_HOST_LAST_DELAY) limit = OVER_HOST_LAST_DELAY;
      if (limit >= 50) begin
        int count;
        count = (limit - 50) / OVER_HOST_SPACING + 1;
        if (count > 5) count = 5;
        for (int step = 0; step < count; step++) points.push_back(50 + ((count > 1) ? step * (limit - 50) / (count - 1) : 0));
      end
      check(points.size() >= 3, $sformatf("%s: a run of %0d cycles leaves %0d delay points, expected at least 3", what,
                                          duration, points.size()));

      foreach (reached[command]) reached[command] = 0;
      for (int rotation = 0; rotation < OVER_HOST_COMMANDS; rotation++) begin
        bit intact;
        over_host_run(core, rebind, length, duration, rotation, points, reached, intact);
        if (!intact) begin
          over_host_prepare(core, length, $sformatf("core %0d, set-up again after a failed run", core), ok);
          if (!ok) return;
        end
      end
      for (int command = 0; command < OVER_HOST_COMMANDS; command++)
        check(reached[command] == points.size(),
              $sformatf("core %0d: %s inside the %s at %0d of %0d delays", core, over_host_name(command),
                        rebind ? "rebinding" : "self-test", reached[command], points.size()));
      over_host_finish(core, rebind);
    end
  endtask

  task automatic test_debug_over_host_selftest();
    watchdog_limit = 1_500_000;
    over_host_sweep(1'b0);
  endtask

  // the rebinding covers the whole program TCM, the program and NOP bundles after it, so that it
  // lasts long enough for commands through the TAP
  task automatic test_debug_over_host_rebind();
    watchdog_limit = 1_500_000;
    over_host_sweep(1'b1);
  endtask
