  // interrupts, halts, steps and breakpoints on core 0 at random points of a random program. The
  // interrupt controller and the debug module are driven by forces on the core's ports, and every
  // handler is a bare RETI, so the architectural results still equal the model's.
  localparam int DEBUG_VBASE = 'h3C0;
  localparam int DEBUG_SOURCES = 15;

  int debug_takes;
  int debug_halts;
  int debug_steps;
  int debug_breakpoints;

  // forces change right after a clock edge, so the design samples them at the next one
  task automatic debug_access(bit write, int space, int index, bit [31:0] wdata, output bit [31:0] rdata,
                              output bit error);
    int waited;
    force dut.g_core[0].u_core.dbg_reg_write = write;
    force dut.g_core[0].u_core.dbg_reg_space = 3'(space);
    force dut.g_core[0].u_core.dbg_reg_index = 6'(index);
    force dut.g_core[0].u_core.dbg_reg_wdata = wdata;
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
      if (owed != 0) check(rdata == owed - 1, $sformatf("branches owed %0d after a step from %0d", rdata, owed));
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
    force dut.g_core[0].u_core.dbg_bp_addr = {4{address}};
    force dut.g_core[0].u_core.dbg_bp_enable = 4'(1 << slot);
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

  // an offer withdrawn without a take may still be taken in the next two cycles, because the
  // core registers the offer at its input
  task automatic debug_interrupt(pg_rng rng);
    int waited;
    bit [4:0] source;
    bit taken;
    source = 5'(rng.below(DEBUG_SOURCES));
    force dut.g_core[0].u_core.irq_source = source;
    force dut.g_core[0].u_core.irq_valid = 1'b1;
    waited = 0;
    taken = 0;
    while (waited < 300 && !taken && dut.g_core[0].u_core.core_halted !== 1'b1) begin
      @(posedge clk);
      #1;
      waited++;
      taken = dut.g_core[0].u_core.irq_take === 1'b1;
    end
    force dut.g_core[0].u_core.irq_valid = 1'b0;
    repeat (2) begin
      if (!taken) begin
        @(posedge clk);
        #1;
        taken = dut.g_core[0].u_core.irq_take === 1'b1;
      end
    end
    if (taken) begin
      debug_takes++;
      check(dut.g_core[0].u_core.irq_take_source == source,
            $sformatf("irq_take_source %0d, offered %0d", dut.g_core[0].u_core.irq_take_source, source));
      check(dut.g_core[0].u_core.core_cause == `PG_CAUSE_IRQ, $sformatf("CAUSE %0d after an interrupt",
                                                                        dut.g_core[0].u_core.core_cause));
    end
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
    force dut.g_core[0].u_core.irq_valid = 1'b0;
    force dut.g_core[0].u_core.dbg_bp_enable = 4'd0;
    boot_cluster(BOOT_FETCH);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;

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
    note($sformatf("core 0: %0d interrupts, %0d halts, %0d steps, %0d breakpoints", debug_takes, debug_halts,
                   debug_steps, debug_breakpoints));
    check(debug_takes > 0 && debug_halts > 0 && debug_breakpoints > 0, "an event kind never happened");

    // EPC and CAUSE of the interrupts are not in the model, so they are checked here and then set
    debug_access(0, 4, 9, 0, rdata, error);
    check(!error && (debug_takes == 0 || rdata == `PG_CAUSE_IRQ), $sformatf("CAUSE reads %0d", rdata));
    debug_access(1, 4, 8, 32'(model.epc[0]), rdata, error);
    debug_access(1, 4, 9, 32'(model.cause[0]), rdata, error);
    release dut.g_core[0].u_core.irq_valid;
    release dut.g_core[0].u_core.irq_source;
    release dut.g_core[0].u_core.dbg_bp_enable;
    release dut.g_core[0].u_core.dbg_bp_addr;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (ok) compare_all();
  endtask
