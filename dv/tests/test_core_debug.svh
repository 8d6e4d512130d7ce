  // interrupts, halts, steps and breakpoints on core 0 at random points of a random program. Interrupts
  // come through irq_in and the interrupt controller, the debug module's side of the core's ports is
  // forced, and every handler is a bare RETI, so the architectural results still equal the model's.
  localparam int DEBUG_VBASE = 'h3C0;
  localparam int DEBUG_SOURCES = 15;
  localparam int DEBUG_SPIN = 'h3B8;

  int debug_takes;
  int debug_halts;
  int debug_steps;
  int debug_breakpoints;
  int debug_slot_halts;

  // values forced onto the core's ports, static because a force may not name an automatic variable
  bit debug_force_write;
  bit [2:0] debug_force_space;
  bit [5:0] debug_force_index;
  bit [31:0] debug_force_wdata;
  bit [9:0] debug_force_address;
  bit [3:0] debug_force_enable;

  // forces change right after a clock edge, so the design samples them at the next one
  task automatic debug_access(bit write, int space, int index, bit [31:0] wdata, output bit [31:0] rdata,
                              output bit error);
    int waited;
    debug_force_write = write;
    debug_force_space = 3'(space);
    debug_force_index = 6'(index);
    debug_force_wdata = wdata;
    force dut.g_core[0].u_core.dbg_reg_write = debug_force_write;
    force dut.g_core[0].u_core.dbg_reg_space = debug_force_space;
    force dut.g_core[0].u_core.dbg_reg_index = debug_force_index;
    force dut.g_core[0].u_core.dbg_reg_wdata = debug_force_wdata;
    force dut.g_core[0].u_core.dbg_reg_valid = 1'b1;
    @(posedge clk);
    #1;
    force dut.g_core[0].u_core.dbg_reg_valid = 1'b0;
    waited = 1;
    while (dut.g_core[0].u_core.dbg_reg_done !== 1'b1 && waited < 8) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(dut.g_core[0].u_core.dbg_reg_done === 1'b1 && waited <= 4,
          $sformatf("register access space %0d index %0d: done after %0d cycles", space, index, waited));
    rdata = dut.g_core[0].u_core.dbg_reg_rdata;
    error = dut.g_core[0].u_core.dbg_reg_error;
    release dut.g_core[0].u_core.dbg_reg_write;
    release dut.g_core[0].u_core.dbg_reg_space;
    release dut.g_core[0].u_core.dbg_reg_index;
    release dut.g_core[0].u_core.dbg_reg_wdata;
    release dut.g_core[0].u_core.dbg_reg_valid;
  endtask

  task automatic debug_pulse_step(bit step);
    if (step) force dut.g_core[0].u_core.dbg_step = 1'b1;
    else force dut.g_core[0].u_core.dbg_resume = 1'b1;
    @(posedge clk);
    #1;
    release dut.g_core[0].u_core.dbg_step;
    release dut.g_core[0].u_core.dbg_resume;
  endtask

  task automatic debug_wait_halted(int limit, output bit halted, output int issued);
    issued = 0;
    halted = 0;
    repeat (limit) begin
      @(posedge clk);
      #1;
      if (dut.g_core[0].u_core.issue_valid === 1'b1) issued++;
      if (dut.g_core[0].u_core.core_halted === 1'b1) begin
        halted = 1;
        break;
      end
    end
  endtask

  // register accesses of a halted core that must answer with an error, or without one
  task automatic debug_check_access_rules();
    bit [31:0] rdata;
    bit error;
    debug_access(0, 0, NUM_REGS, 0, rdata, error);
    if (NUM_REGS < 64) check(error, "general register index NUM_REGS answered without error");
    debug_access(0, 1, 8, 0, rdata, error);
    check(error, "predicate index 8 answered without error");
    debug_access(0, 2, 4, 0, rdata, error);
    check(error, "accumulator index 4 answered without error");
    debug_access(0, 4, 12, 0, rdata, error);
    check(error, "control index 12 answered without error");
    debug_access(0, 5, 0, 0, rdata, error);
    check(error, "space 5 answered without error");
    debug_access(0, 1, 0, 0, rdata, error);
    check(!error && rdata == 32'd1, $sformatf("p0 reads 0x%08h, error %0d", rdata, error));
    debug_access(1, 4, 11, 32'h3, rdata, error);
    check(!error, "write of the branches owed answered with an error");
    // each space written and read back, then restored
    for (int space = 0; space < 4; space++) begin
      bit [31:0] saved;
      bit [31:0] pattern;
      int index;
      index = (space == 0) ? 5 : 3;
      debug_access(0, space, index, 0, saved, error);
      pattern = (space == 1) ? {31'd0, !saved[0]} : (space == 3) ? {24'd0, 8'h5A ^ saved[7:0]} : ~saved;
      debug_access(1, space, index, pattern, rdata, error);
      check(!error, $sformatf("write of space %0d answered with an error", space));
      debug_access(0, space, index, 0, rdata, error);
      check(!error && rdata == pattern, $sformatf("space %0d index %0d reads 0x%08h after writing 0x%08h", space,
                                                  index, rdata, pattern));
      debug_access(1, space, index, saved, rdata, error);
      debug_access(0, space, index, 0, rdata, error);
      check(rdata == saved, $sformatf("space %0d index %0d not restored", space, index));
    end
  endtask

  // a halt request, up to three steps, then a resume
  task automatic debug_halt_and_step(pg_rng rng);
    bit halted;
    int issued;
    bit [31:0] rdata;
    bit [31:0] owed;
    bit error;
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h2);
    debug_wait_halted(400, halted, issued);
    if (!halted) return;
    debug_halts++;
    if (dut.g_core[0].u_core.dbg_halt_reason != `PG_HALT_REQUEST) return;
    debug_access(0, 4, 0, 0, rdata, error);
    check(!error && rdata[9:0] == dut.g_core[0].u_core.dbg_pc,
          $sformatf("control PC reads 0x%08h, dbg_pc %0d", rdata, dut.g_core[0].u_core.dbg_pc));
    if (debug_halts == 1) debug_check_access_rules();
    debug_access(0, 4, 11, 0, owed, error);
    if (owed != 0) debug_slot_halts++;
    repeat (rng.below(4)) begin
      debug_access(0, 4, 11, 0, owed, error);
      check(!error && owed <= 2, $sformatf("branches owed reads 0x%08h", owed));
      debug_pulse_step(1);
      debug_wait_halted(200, halted, issued);
      check(halted, "core did not halt again after a step");
      if (!halted) return;
      if (dut.g_core[0].u_core.dbg_halt_reason != `PG_HALT_STEP) return;
      debug_steps++;
      check(issued == 1, $sformatf("step issued %0d bundles", issued));
      debug_access(0, 4, 11, 0, rdata, error);
      // a stepped taken branch owes two slots of its own
      if (owed != 0)
        check(rdata == owed - 1 || rdata == 2, $sformatf("branches owed %0d after a step from %0d", rdata, owed));
    end
    debug_pulse_step(0);
  endtask

  // a breakpoint on a bundle that has just issued, which a loop may reach again, or on one ahead
  task automatic debug_breakpoint(pg_rng rng);
    bit halted;
    int issued;
    int slot;
    bit [9:0] address;
    slot = rng.below(4);
    address = dut.g_core[0].u_core.issue_pc + 10'(rng.below(2) ? 0 : 1 + rng.below(6));
    debug_force_address = address;
    debug_force_enable = 4'(1 << slot);
    force dut.g_core[0].u_core.dbg_bp_addr = {4{debug_force_address}};
    force dut.g_core[0].u_core.dbg_bp_enable = debug_force_enable;
    debug_wait_halted(300, halted, issued);
    if (halted && dut.g_core[0].u_core.dbg_halt_reason == `PG_HALT_BREAKPOINT) begin
      debug_breakpoints++;
      check(dut.g_core[0].u_core.dbg_pc == address && dut.g_core[0].u_core.dbg_bp_hit == 2'(slot),
            $sformatf("breakpoint %0d at %0d: halted at %0d, hit %0d", slot, address,
                      dut.g_core[0].u_core.dbg_pc, dut.g_core[0].u_core.dbg_bp_hit));
      debug_pulse_step(0);
      // the resumed core moves past the breakpoint that stopped it
      debug_wait_halted(2, halted, issued);
      check(!halted, "resumed core halted again at once");
    end
    force dut.g_core[0].u_core.dbg_bp_enable = 4'd0;
  endtask

  // interrupts come from the interrupt controller: a rising edge on irq_in, routed to task 0
  bit debug_count_takes;
  bit debug_take_seen;

  always @(posedge clk) begin
    if (debug_count_takes && dut.g_core[0].u_core.irq_take === 1'b1) begin
      debug_takes++;
      debug_take_seen = 1'b1;
      check(dut.g_core[0].u_core.irq_take_source < DEBUG_SOURCES,
            $sformatf("core 0 took source %0d, never raised", dut.g_core[0].u_core.irq_take_source));
    end
  end

  task automatic debug_interrupt(pg_rng rng);
    int line;
    int waited;
    line = rng.below(DEBUG_SOURCES);
    debug_take_seen = 1'b0;
    irq_in[line] <= 1'b1;
    repeat (3) @(posedge clk);
    irq_in[line] <= 1'b0;
    waited = 0;
    while (waited < 300 && !debug_take_seen && dut.g_core[0].u_core.core_halted !== 1'b1) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (debug_take_seen)
      check(dut.g_core[0].u_core.core_cause == `PG_CAUSE_IRQ, $sformatf("CAUSE %0d after an interrupt",
                                                                        dut.g_core[0].u_core.core_cause));
  endtask

  task automatic test_core_debug();
    bit ok;
    bit halted;
    bit error;
    bit [31:0] rdata;
    int issued;
    int action;
    pg_rng rng;
    pg_program prog;
    rng = new(test_seed);
    compare_counts = 0;
    debug_takes = 0;
    debug_halts = 0;
    debug_steps = 0;
    debug_breakpoints = 0;
    debug_slot_halts = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_random_program generator;
      generator = new(views[core], test_seed * 1000 + core, (core == 0) ? 800 : 48);
      prog = generator.generate_program(core);
      if (core == 0) begin
        // EPC and CAUSE change under the interrupts, so MFSR reads the core index instead
        foreach (prog.bundles[index]) begin
          for (int slot = 0; slot < NUM_UNITS; slot++) begin
            slot_t op;
            op = prog.bundles[index][32*slot+:32];
            if (f_class(op) == CLASS_ALU && f_op(op) == ALU_RR && f_fn(op) == FN_MFSR &&
                (f_ra(op) == SR_EPC || f_ra(op) == SR_CAUSE))
              prog.bundles[index][32*slot+:32] = enc_mfsr(f_rd(op), 0);
          end
        end
        // three branches to themselves, so every boundary lies in a delay slot, then a HALT
        while (prog.size() < DEBUG_SPIN) prog.nops(1);
        repeat (3) void'(prog.add1(enc_br(0)));
        void'(prog.add1(enc_halt()));
        while (prog.size() < DEBUG_VBASE + 4) prog.nops(1);
        for (int source = 0; source < DEBUG_SOURCES; source++) begin
          void'(prog.add1(enc_reti()));
          prog.nops(3);
        end
      end
      images[core].take(prog);
      fill_data(images[core], DATA_BYTES / 4, test_seed * 77 + core);
      images[core].req[3] = 1'b1;
    end
    force dut.g_core[0].u_core.dbg_bp_enable = 4'd0;
    boot_cluster(BOOT_FETCH);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    for (int source = 0; source < DEBUG_SOURCES; source++) reg_write(`PG_REG_IRQ_ROUTE + 4 * source, 32'h8);
    debug_count_takes = 1'b1;

    // core 0 ends at its HALT operation, which leaves halt reason 0
    forever begin
      repeat (rng.below(16)) @(posedge clk);
      #1;
      if (dut.g_core[0].u_core.core_halted === 1'b1) break;
      action = rng.below(3);
      case (action)
        0: debug_interrupt(rng);
        1: debug_halt_and_step(rng);
        default: debug_breakpoint(rng);
      endcase
      if (dut.g_core[0].u_core.core_halted === 1'b1 &&
          dut.g_core[0].u_core.dbg_halt_reason == `PG_HALT_OTHER) break;
      if (dut.g_core[0].u_core.core_halted === 1'b1) debug_pulse_step(0);
      if (pg_tb_pkg::cycle > 400000) break;
    end
    debug_wait_halted(100000, halted, issued);
    check(halted && dut.g_core[0].u_core.dbg_halt_reason == `PG_HALT_OTHER, "core 0 did not reach its HALT");

    // the spin: interrupts are never taken, halts stop in delay slots and steps keep the branches owed
    debug_access(1, 4, 0, DEBUG_SPIN, rdata, error);
    debug_pulse_step(0);
    repeat (3) begin
      bit [31:0] owed;
      int waited;
      repeat (rng.below(20)) @(posedge clk);
      waited = debug_takes;
      irq_in[rng.below(DEBUG_SOURCES)] <= 1'b1;
      repeat (60) @(posedge clk);
      irq_in <= '0;
      waited = debug_takes - waited;
      check(waited == 0, "interrupt taken in the spin of branches");
      reg_write(core_reg(0, `PG_CORE_CTRL), 32'h2);
      debug_wait_halted(400, halted, issued);
      check(halted && dut.g_core[0].u_core.dbg_halt_reason == `PG_HALT_REQUEST, "spin not halted by CTRL.HALT");
      debug_access(0, 4, 11, 0, owed, error);
      check(owed == 2, $sformatf("spin halted with %0d delay slots owed", owed));
      if (owed != 0) debug_slot_halts++;
      debug_access(0, 4, 0, 0, rdata, error);
      check(rdata >= DEBUG_SPIN && rdata < DEBUG_SPIN + 3, $sformatf("spin halted at %0d", rdata));
      debug_pulse_step(1);
      debug_wait_halted(200, halted, issued);
      check(halted && issued == 1 && dut.g_core[0].u_core.dbg_halt_reason == `PG_HALT_STEP,
            $sformatf("step in the spin: halted %0d, %0d bundles issued", halted, issued));
      check(dut.g_core[0].u_core.dbg_pc == 10'(DEBUG_SPIN + (rdata - DEBUG_SPIN + 1) % 3),
            $sformatf("step from %0d stopped at %0d", rdata, dut.g_core[0].u_core.dbg_pc));
      debug_pulse_step(0);
    end

    // a write of PC drops the branches owed
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h2);
    debug_wait_halted(400, halted, issued);
    debug_access(1, 4, 0, DEBUG_SPIN + 3, rdata, error);
    debug_access(0, 4, 11, 0, rdata, error);
    check(rdata == 0, $sformatf("%0d delay slots owed after a write of PC", rdata));
    debug_pulse_step(0);
    debug_wait_halted(200, halted, issued);
    check(halted && issued == 1 && dut.g_core[0].u_core.dbg_halt_reason == `PG_HALT_OTHER,
          "the HALT after the spin did not stop the core");

    note($sformatf("core 0: %0d interrupts, %0d halts (%0d in delay slots), %0d steps, %0d breakpoints",
                   debug_takes, debug_halts, debug_slot_halts, debug_steps, debug_breakpoints));
    check(debug_takes > 0 && debug_halts > 0 && debug_breakpoints > 0, "an event kind never happened");

    // EPC and CAUSE of the interrupts are not in the model, so they are checked here and then set
    debug_access(0, 4, 9, 0, rdata, error);
    check(!error && (debug_takes == 0 || rdata == `PG_CAUSE_IRQ), $sformatf("CAUSE reads %0d", rdata));
    debug_access(1, 4, 8, 32'(model.epc[0]), rdata, error);
    debug_access(1, 4, 9, 32'(model.cause[0]), rdata, error);
    release dut.g_core[0].u_core.dbg_bp_enable;
    release dut.g_core[0].u_core.dbg_bp_addr;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (ok) compare_all();
  endtask
