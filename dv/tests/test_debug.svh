  // a stop of core 0 after a RESUME or STEP: the model follows the issued bundles
  task automatic debug_stop(int reason, int breakpoint_index, bit from_halted, string when, output int issued,
                            output bit ok);
    dbg_wait_halted(0, when, ok);
    issued = 0;
    if (!ok) return;
    issued = sync_model(0, from_halted, when);
    model_halted(0);
    model.fw_core_halted[0] = 1'b1;
    dbg_check_halt(0, reason, breakpoint_index, when);
  endtask

  task automatic debug_step(string when, output bit ok);
    int issued;
    dbg_expect_ok(`PG_DBG_OP_STEP, dbg_core_addr(0), 32'h0, when);
    model.debug_resume(0);
    debug_stop(`PG_HALT_STEP, 0, 1, when, issued, ok);
    check(issued == 1, $sformatf("%s: %0d bundles issued by one STEP", when, issued));
  endtask

  task automatic debug_resume(string when);
    dbg_expect_ok(`PG_DBG_OP_RESUME, dbg_core_addr(0), 32'h0, when);
    model.debug_resume(0);
    model.fw_core_halted[0] = 1'b0;
  endtask

  // commands that end with ERROR and change nothing
  task automatic debug_error_cases_halted();
    bit [31:0] result;
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_PRED, 8), 32'h0, "predicate index 8");
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_ACC_LO, 4), 32'h0, "accumulator index 4");
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_ACC_HI, 5), 32'h0,
                     "accumulator high index 5");
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_CTRL, 12), 32'h0, "control index 12");
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, 5, 0), 32'h0, "register space 5");
    dbg_expect_error(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(0, `PG_DBG_SPACE_PRED, 9), 32'h1, "write of predicate 9");
    dbg_expect_error(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(0, `PG_DBG_SPACE_CTRL, 40), 32'h0, "write of control 40");
    dbg_expect_error(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(0, 7, 1), 32'h0, "write of register space 7");
    if (NUM_REGS < 64) begin
      dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, NUM_REGS), 32'h0,
                       "general register NUM_REGS");
      dbg_expect_error(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, 63), 32'hBAD0_0063,
                       "write of general register 63");
    end

    // unknown operations
    for (int op = 11; op < 16; op++) dbg_expect_error(4'(op), dbg_core_addr(0), 32'h0, "unknown OP");

    // cores that are not built
    if (NUM_CORES < 8) begin
      dbg_expect_error(`PG_DBG_OP_HALT, dbg_core_addr(NUM_CORES), 32'h0, "HALT of a core that is not built");
      dbg_expect_error(`PG_DBG_OP_STATUS, dbg_core_addr(NUM_CORES), 32'h0, "STATUS of a core that is not built");
      dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(NUM_CORES, 0, 1), 32'h0,
                       "REG_READ of a core that is not built");
      dbg_expect_error(`PG_DBG_OP_BP_WRITE, dbg_core_addr(NUM_CORES) | 32'h2, 32'h8000_0001,
                       "BP_WRITE of a core that is not built");
      dbg_expect_error(`PG_DBG_OP_BP_READ, dbg_core_addr(NUM_CORES), 32'h0, "BP_READ of a core that is not built");
      dbg_expect_error(`PG_DBG_OP_STEP, dbg_core_addr(7), 32'h0, "STEP of core 7");
    end

    // a core with no task is halted in state idle, not in state halted
    if (NUM_CORES > 1) begin
      dbg_expect(`PG_DBG_OP_STATUS, dbg_core_addr(1), 32'h0, `PG_DBG_OK, "STATUS of an idle core", result);
      check(result[19:16] == `PG_ST_IDLE && result[21] && !result[20],
            $sformatf("idle core 1: STATUS 0x%08h, expected state idle and halted", result));
      dbg_expect_error(`PG_DBG_OP_RESUME, dbg_core_addr(1), 32'h0, "RESUME of an idle core");
      dbg_expect_error(`PG_DBG_OP_STEP, dbg_core_addr(1), 32'h0, "STEP of an idle core");
    end
  endtask

  // every space written; the exit code reads what was written
  task automatic debug_register_writes();
    dbg_write_register(0, `PG_DBG_SPACE_GPR, 16, 32'hC0DE_0016, "write of r16");
    dbg_write_register(0, `PG_DBG_SPACE_GPR, 24, 32'h0000_0100, "write of r24");
    dbg_write_register(0, `PG_DBG_SPACE_GPR, 0, 32'h7654_3210, "write of r0");
    dbg_write_register(0, `PG_DBG_SPACE_GPR, NUM_REGS - 1, 32'h8000_0001, "write of the last register");
    dbg_write_register(0, `PG_DBG_SPACE_PRED, 7, 32'h0000_0001, "write of p7");
    dbg_write_register(0, `PG_DBG_SPACE_PRED, 3, 32'hFFFF_FFFE, "write of p3 with bit 0 clear");
    dbg_write_register(0, `PG_DBG_SPACE_PRED, 0, 32'h0000_0000, "write of p0, dropped");
    dbg_write_register(0, `PG_DBG_SPACE_ACC_LO, 1, 32'h8765_4321, "write of a1 low");
    dbg_write_register(0, `PG_DBG_SPACE_ACC_HI, 1, 32'h0000_00A5, "write of a1 high");
    dbg_write_register(0, `PG_DBG_SPACE_ACC_HI, 3, 32'h0000_0080, "write of a3 high");
    dbg_write_register(0, `PG_DBG_SPACE_ACC_LO, 2, 32'h0000_0042, "write of a2 low");

    // level 0 repeats two exit bundles three times; level 1 holds values without running
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_L0_START, 32'(dbg_at_exit_loop), "write of loop 0 start");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_L0_END, 32'(dbg_at_exit_loop + 1), "write of loop 0 end");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_L0_COUNT, 32'h3, "write of loop 0 count");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_L1_START, 32'h155, "write of loop 1 start");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_L1_END, 32'h2AA, "write of loop 1 end");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_L1_COUNT, 32'hBEEF, "write of loop 1 count");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_LOOP_ON, 32'h1, "write of the loop levels");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_EPC, 32'h123, "write of EPC");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_CAUSE, 32'h6, "write of CAUSE");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_IMASK, 32'h1, "write of the interrupt mask");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_BRANCHES, 32'h3, "write of the branches owed, ignored");
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC, 32'(dbg_at_exit), "write of PC");
  endtask

  // data TCM, program TCM and marks, external memory, register block, and refusals
  task automatic debug_memory_halted();
    bit [31:0] dtcm_last;
    bit [31:0] ptcm0;
    bit [31:0] marks0;
    bit [31:0] value;
    dtcm_last = `PG_ADDR_DTCM_BASE + (32'(NUM_CORES - 1) << `PG_WINDOW_SHIFT);
    ptcm0 = `PG_ADDR_PTCM_BASE;
    marks0 = `PG_ADDR_PTCM_BASE + `PG_MARK_OFFSET;

    dbg_mem_read(`PG_ADDR_DTCM_BASE + DATA_DST + 8, "data TCM of core 0");
    dbg_mem_read(`PG_ADDR_TASK_BASE + DATA_DST + 12, "data TCM of task 0");
    dbg_mem_write(dtcm_last + 32'h3300, 32'hD0D0_1234, "data TCM word of the last core");
    dbg_mem_read(dtcm_last + 32'h3300, "data TCM word of the last core, read back");
    dbg_mem_write(dtcm_last + `PG_DEFECT_BASE + 32'h40, 32'h0BAD_F00D, "defect record of the last core");
    dbg_mem_read(dtcm_last + `PG_DEFECT_BASE + 32'h40, "defect record of the last core, read back");
    dbg_mem_read(`PG_ADDR_OWN_BASE + DATA_DST, "the own-TCM alias, which the debug initiator does not have");

    dbg_mem_read(ptcm0 + 32 * dbg_at_split + 4 * (NUM_UNITS - 1), "program TCM of halted core 0, split bundle");
    dbg_mem_read(ptcm0 + 32 * dbg_at_branch, "program TCM of halted core 0, branch");
    dbg_mem_write(ptcm0 + 32 * (dbg_at_exit + 40), 32'h0, "one program TCM word, no bundle half");
    dbg_mem_write(marks0 + 4 * (dbg_at_exit + 40), 32'h1, "fallback mark of an unused bundle");
    dbg_mem_read(marks0 + 4 * (dbg_at_exit + 40), "fallback mark, read back");
    dbg_mem_write(marks0 + 4 * (dbg_at_exit + 40), 32'hFFFF_FFFE, "fallback mark cleared");
    dbg_mem_read(marks0 + 4 * (dbg_at_exit + 40), "fallback mark, read back cleared");

    ext_write32(SCRATCH_AREA + 32'h40, 32'h1357_9BDF);
    dbg_mem_read(SCRATCH_AREA + 32'h40, "external memory");
    dbg_mem_read(SCRATCH_AREA + 32'h42, "external memory, low address bits ignored");
    dbg_mem_write(SCRATCH_AREA + 32'h84, 32'h2468_ACE0, "external memory word");
    dbg_mem_read(SCRATCH_AREA + 32'h84, "external memory word, read back");

    dbg_mem_read(`PG_ADDR_CSR_BASE + `PG_REG_ID, "register block ID");
    dbg_mem_read(`PG_ADDR_CSR_BASE + `PG_REG_CONFIG, "register block CONFIG");
    dbg_mem_write(`PG_ADDR_CSR_BASE + `PG_REG_BOOT_TABLE, 32'h4000_7700, "BOOT_TABLE, no boot running");
    reg_read(`PG_REG_BOOT_TABLE, value);
    check(value == 32'h4000_7700, $sformatf("BOOT_TABLE 0x%08h after a debug write of 0x40007700", value));
    dbg_mem_read(`PG_ADDR_CSR_BASE + `PG_REG_BOOT_TABLE, "BOOT_TABLE, read back");
    dbg_check_firewall_log("after the debug writes to a halted core");
  endtask

  task automatic test_debug_halt_step();
    bit ok;
    int issued;
    bit [31:0] result;
    bit [31:0] status;
    watchdog_limit = 4_000_000;
    debug_fault_map();
    debug_image();

    // breakpoints and ERROR cases before boot, the cores halted and no boot running
    debug_boot_prepare(ok);
    if (!ok) return;
    dbg_bp_write(0, 0, dbg_at_branch, 1);
    dbg_bp_write(0, 1, dbg_at_branch + 2, 1);
    dbg_bp_write(0, 2, dbg_at_split, 1);
    dbg_bp_write(0, 3, dbg_at_spin + 1, 0);
    dbg_check_breakpoints(0, "before boot");

    // register access and stepping are refused while boot runs; a slow memory keeps it running,
    // slower still when TCK is slow
    u_mem.set_latency(2000 * u_jtag.rate_scale(), 2400 * u_jtag.rate_scale());
    debug_boot_start();
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, 1), 32'h0, "REG_READ while boot runs");
    dbg_expect_error(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, 1), 32'h5, "REG_WRITE while boot runs");
    dbg_expect_error(`PG_DBG_OP_RESUME, dbg_core_addr(0), 32'h0, "RESUME while boot runs");
    dbg_expect_error(`PG_DBG_OP_STEP, dbg_core_addr(0), 32'h0, "STEP while boot runs");
    reg_read(`PG_REG_STATUS, status);
    check(status[0], $sformatf("boot ended before the commands of the boot-running case completed (STATUS 0x%08h)",
                               status));
    u_mem.set_latency(2, 2);
    debug_boot_wait(ok);
    if (!ok) return;

    // the first breakpoint stops the core before the branch
    debug_stop(`PG_HALT_BREAKPOINT, 0, 0, "run to breakpoint 0 at the branch", issued, ok);
    if (!ok) return;
    dbg_compare_registers(0, 1, "at breakpoint 0");

    // single steps over the branch, both delay slots and the target
    debug_step("step over the branch", ok);
    if (!ok) return;
    dbg_compare_registers(0, 0, "in the first delay slot");
    // this step ends before breakpoint 1 and reports the step
    debug_step("step over the first delay slot", ok);
    if (!ok) return;
    dbg_compare_registers(0, 0, "in the second delay slot");
    debug_step("step over the second delay slot", ok);
    if (!ok) return;
    check(model.pc[0] == dbg_at_target, $sformatf("steps through the delay slots end at %0d, the target is %0d",
                                                  model.pc[0], dbg_at_target));
    debug_step("step over the branch target", ok);
    if (!ok) return;
    dbg_compare_registers(0, 0, "after the steps");

    // back to the branch by a PC write; breakpoint 1 in the second delay slot stops the resume,
    // and the first bundle after RESUME passes breakpoint 0
    dbg_write_register(0, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC, 32'(dbg_at_branch), "PC back to the branch");
    debug_resume("resume from the branch");
    debug_stop(`PG_HALT_BREAKPOINT, 1, 1, "breakpoint 1 in a delay slot", issued, ok);
    if (!ok) return;
    check(model.branches_owed(0) == 1, $sformatf("breakpoint in a delay slot: the model owes %0d slots",
                                                 model.branches_owed(0)));
    dbg_compare_registers(0, 0, "at breakpoint 1 in a delay slot");

    // resume past breakpoint 1 to breakpoint 2 on the split bundle, then step over it
    debug_resume("resume past breakpoint 1");
    debug_stop(`PG_HALT_BREAKPOINT, 2, 1, "breakpoint 2 on the split bundle", issued, ok);
    if (!ok) return;
    debug_step("step over the split bundle", ok);
    if (!ok) return;
    dbg_compare_register(0, `PG_DBG_SPACE_GPR, 20, "first load of the stepped split bundle");
    dbg_compare_register(0, `PG_DBG_SPACE_GPR, 21, "second load of the stepped split bundle");
    dbg_compare_registers(0, 0, "after the split bundle");

    // breakpoints 0 to 2 disabled, breakpoint 3 enabled inside the spin
    dbg_bp_write(0, 0, dbg_at_branch, 0);
    dbg_bp_write(0, 1, dbg_at_branch + 2, 0);
    dbg_bp_write(0, 2, dbg_at_split, 0);
    dbg_bp_write(0, 3, dbg_at_spin + 1, 1);
    dbg_check_breakpoints(0, "after enable and disable");
    debug_resume("resume to the spin");
    debug_stop(`PG_HALT_BREAKPOINT, 3, 1, "breakpoint 3 in the spin", issued, ok);
    if (!ok) return;
    dbg_compare_registers(0, 0, "at breakpoint 3");

    // running: register access, RESUME and STEP end with ERROR, and a write into the running
    // core's program TCM is refused
    dbg_bp_write(0, 3, dbg_at_spin + 1, 0);
    debug_resume("resume into the spin");
    dbg_expect_error(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, 7), 32'h0, "REG_READ of a running core");
    dbg_expect_error(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, 7), 32'h0,
                     "REG_WRITE of a running core");
    dbg_expect_error(`PG_DBG_OP_STEP, dbg_core_addr(0), 32'h0, "STEP of a running core");
    dbg_expect_error(`PG_DBG_OP_RESUME, dbg_core_addr(0), 32'h0, "RESUME of a running core");
    dbg_expect(`PG_DBG_OP_STATUS, dbg_core_addr(0), 32'h0, `PG_DBG_OK, "STATUS of a running core", result);
    check(result[19:16] == `PG_ST_RUNNING && result[20] && !result[21],
          $sformatf("running core 0: STATUS 0x%08h, expected state running", result));
    dbg_mem_write(`PG_ADDR_PTCM_BASE + 32 * (dbg_at_exit + 40), 32'h0, "program TCM of running core 0");
    dbg_mem_write(`PG_ADDR_PTCM_BASE + `PG_MARK_OFFSET + 4 * dbg_at_spin, 32'h1, "fallback mark of running core 0");
    dbg_check_firewall_log("after refused debug writes");

    // HALT inside the spin stops the core inside delay slots
    dbg_expect_ok(`PG_DBG_OP_HALT, dbg_core_addr(0), 32'h0, "HALT in the spin");
    debug_stop(`PG_HALT_REQUEST, 0, 1, "halt request in the spin", issued, ok);
    if (!ok) return;
    check(model.branches_owed(0) > 0, "the spin halted outside delay slots, which it has none of");
    dbg_expect_ok(`PG_DBG_OP_HALT, dbg_core_addr(0), 32'h0, "HALT of a halted core");
    check(issued_pcs[0].size() == 0, "HALT of a halted core issued bundles");
    dbg_check_halt(0, `PG_HALT_REQUEST, 0, "after a second HALT");
    dbg_compare_registers(0, 0, "halted in the spin");

    debug_error_cases_halted();
    dbg_check_breakpoints(0, "after the ERROR cases");
    debug_memory_halted();

    // writes of every space, read back, then the exit runs on them to its HALT operation
    debug_register_writes();
    dbg_compare_registers(0, 1, "after the register writes");
    debug_resume("resume at the exit");
    debug_stop(`PG_HALT_OTHER, 0, 1, "HALT operation at the end", issued, ok);
    if (!ok) return;
    dbg_compare_registers(0, 0, "after the exit");
    compare_all();
  endtask

  // DR-15: a TAP reset while a debug read of external memory is owed. The captures stay BUSY
  // until the read's response has come back and been dropped, and the next command gets its
  // own result, never the memory word.
  longint unsigned dbg_read_taken_cycle;
  longint unsigned dbg_read_answered_cycle;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid === 5'd17)
      dbg_read_taken_cycle = pg_tb_pkg::cycle;
    if (rst_n === 1'b1 && axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid === 5'd17 && axi_rlast === 1'b1)
      dbg_read_answered_cycle = pg_tb_pkg::cycle;
  end

  // core 0 runs the debug program up to breakpoint 0 and stops there
  task automatic debug_halted_core0(output bit ok);
    int issued;
    debug_fault_map();
    debug_image();
    debug_boot_prepare(ok);
    if (!ok) return;
    dbg_bp_write(0, 0, dbg_at_branch, 1);
    debug_boot_start();
    debug_boot_wait(ok);
    if (!ok) return;
    debug_stop(`PG_HALT_BREAKPOINT, 0, 0, "run to breakpoint 0", issued, ok);
    if (!ok) return;
  endtask

  task automatic test_jtag_reset_debug_access();
    bit ok;
    bit [31:0] result;
    bit [31:0] expected;
    bit known;
    bit [31:0] stale;
    dbg_capture_t captured;
    int busy_scans;
    longint unsigned started;
    watchdog_limit = 2_000_000;
    debug_halted_core0(ok);
    if (!ok) return;
    stale = 32'hDEAD_0015;
    ext_write32(SCRATCH_AREA + 32'h100, stale);
    void'(model.debug_reg_read(0, `PG_DBG_SPACE_GPR, 4, expected, known));
    check(expected != stale, "test setup: the register value equals the memory word");

    // slow read data with little ready on every channel
    u_mem.set_latency(3000, 3200);
    u_mem.set_backpressure(15);
    dbg_read_taken_cycle = 0;
    dbg_read_answered_cycle = 0;
    dbg_scan(`PG_DBG_OP_MEM_READ, SCRATCH_AREA + 32'h100, 32'h0, captured);
    check(captured.status != `PG_DBG_BUSY, "MEM_READ not taken");
    started = pg_tb_pkg::cycle;
    while (dbg_read_taken_cycle == 0 && pg_tb_pkg::cycle - started < 5000) @(posedge clk);
    check(dbg_read_taken_cycle != 0, "the debug read did not reach the AXI4 manager");
    repeat (20) @(posedge clk);
    check(dbg_read_answered_cycle == 0, "the debug read was answered before the TAP reset");

    // TAP reset while the response is owed; IDCODE is selected again
    u_jtag.pulse_trst();
    u_jtag.clock_tms(1'b0);
    dbg_select();
    busy_scans = 0;
    for (int polls = 0; polls < 40; polls++) begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      if (captured.status != `PG_DBG_BUSY) break;
      busy_scans++;
    end
    check(captured.status != `PG_DBG_BUSY, "captures still BUSY 40 scans after the TAP reset");
    // Capture-DR comes two and a half TCK periods after the scan starts, so two are a safe margin
    check(dbg_read_answered_cycle != 0 &&
          dbg_read_answered_cycle < dbg_last_capture_cycle + longint'(4 * u_jtag.half() / 2.5ns),
          $sformatf("capture of the scan from cycle %0d not BUSY while the aborted read was still owed (answered at %0d)",
                    dbg_last_capture_cycle, dbg_read_answered_cycle));
    check(busy_scans > 0, "no BUSY capture after the TAP reset while the aborted read was owed");
    check(captured.status == `PG_DBG_OK && captured.op == `PG_DBG_OP_NOP && captured.result == '0,
          $sformatf("first capture after the TAP reset: STATUS %0d OP %0d RESULT 0x%08h, expected OK, OP 0 and zero",
                    captured.status, captured.op, captured.result));
    check(captured.result != stale, "the aborted read's word reached the capture");
    note($sformatf("%0d BUSY captures after the TAP reset, read answered at cycle %0d", busy_scans,
                   dbg_read_answered_cycle));
    u_mem.set_latency(2, 2);
    u_mem.set_backpressure(100);

    // the next command gets its own result
    dbg_expect(`PG_DBG_OP_REG_READ, dbg_reg_addr(0, `PG_DBG_SPACE_GPR, 4), 32'h0, `PG_DBG_OK, "REG_READ after the TAP reset",
               result);
    check(result == expected, $sformatf("REG_READ r4 after the TAP reset gave 0x%08h, model 0x%08h (memory word 0x%08h)",
                                        result, expected, stale));
    dbg_mem_read(SCRATCH_AREA + 32'h100, "MEM_READ again after the TAP reset");
    dbg_check_halt(0, `PG_HALT_BREAKPOINT, 0, "after the TAP reset");
  endtask

  // rst_n alone while a debug command runs: BUSY during the reset, breakpoints cleared after
  task automatic test_debug_rst_n();
    bit ok;
    bit [31:0] result;
    dbg_capture_t captured;
    watchdog_limit = 2_000_000;
    debug_halted_core0(ok);
    if (!ok) return;
    dbg_bp_write(0, 1, dbg_at_split, 1);
    dbg_bp_write(0, 2, 32'h3FF, 0);
    dbg_bp_write(0, 3, dbg_at_spin, 1);
    if (NUM_CORES > 1) dbg_bp_write(NUM_CORES - 1, 0, 5, 1);
    dbg_check_breakpoints(0, "before the main reset");

    // a slow debug read is running when rst_n is asserted
    u_mem.set_latency(3000, 3000);
    dbg_scan(`PG_DBG_OP_MEM_READ, SCRATCH_AREA + 32'h200, 32'h0, captured);
    check(captured.status != `PG_DBG_BUSY, "MEM_READ not taken");
    repeat (100) @(posedge clk);
    rst_n <= 1'b0;
    for (int polls = 0; polls < 3; polls++) begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      check(captured.status == `PG_DBG_BUSY, $sformatf("capture %0d during rst_n: STATUS %0d, expected BUSY", polls,
                                                       captured.status));
    end
    dbg_scan(`PG_DBG_OP_BP_WRITE, dbg_core_addr(0), 32'h8000_0007, captured);
    check(captured.status == `PG_DBG_BUSY, "capture during rst_n with a BP_WRITE: not BUSY");
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    window_base = 32'h0;
    clear_observed();
    u_mem.clear_log();
    u_mem.set_latency(2, 2);
    model.debug_reset();

    // the aborted read ends with ERROR once the clock side is idle again
    for (int polls = 0; polls < DBG_POLLS; polls++) begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      if (captured.status != `PG_DBG_BUSY) break;
    end
    check(captured.status == `PG_DBG_ERROR && captured.op == `PG_DBG_OP_MEM_READ && captured.result == '0,
          $sformatf("after the main reset: STATUS %0d OP %0d RESULT 0x%08h, expected the aborted MEM_READ with ERROR",
                    captured.status, captured.op, captured.result));

    // a command right after the release is taken once the clock side is idle
    dbg_expect(`PG_DBG_OP_STATUS, dbg_core_addr(0), 32'h0, `PG_DBG_OK, "STATUS after the main reset", result);
    check(result[21] && !result[20], $sformatf("core 0 after the main reset: STATUS 0x%08h, expected halted", result));
    dbg_check_breakpoints(0, "after the main reset");
    if (NUM_CORES > 1) dbg_check_breakpoints(NUM_CORES - 1, "after the main reset");
  endtask
