  // debug access register

  localparam bit [3:0] DBG_IR_DEBUG = 4'b1000;
  localparam int DBG_POLLS = 64;
  localparam int DBG_HALT_POLLS = 200;

  typedef struct {
    bit [1:0]  status;
    bit [7:0]  halted;
    bit [31:0] result;
    bit [3:0]  op;
  } dbg_capture_t;

  dbg_capture_t dbg_last;
  longint unsigned dbg_last_capture_cycle;

  // bundles issued by each core since reset, in order
  bit [9:0] issued_pcs[NUM_CORES][$];

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_issued
    always @(posedge clk) begin
      if (rst_n !== 1'b1) issued_pcs[core].delete();
      else if (dut.g_core[core].u_core.issue_valid === 1'b1 && dut.g_core[core].u_core.selftest_busy !== 1'b1)
        issued_pcs[core].push_back(dut.g_core[core].u_core.issue_pc);
    end
  end

  function automatic bit [31:0] dbg_core_addr(int core);
    return 32'(core) << 16;
  endfunction

  function automatic bit [31:0] dbg_reg_addr(int core, int space, int index);
    return (32'(core) << 16) | (32'(space) << 8) | 32'(index);
  endfunction

  task automatic dbg_select();
    bit [3:0] captured;
    u_jtag.shift_ir(DBG_IR_DEBUG, captured);
    check(captured == 4'b0001, $sformatf("Capture-IR gave %04b selecting DEBUG", captured));
  endtask

  // the TAP from Test-Logic-Reset to DEBUG, and a NOP that must report OK
  task automatic dbg_open(output bit ok);
    bit [1:0] status;
    bit [31:0] result;
    u_jtag.tck_half = 5ns;
    u_jtag.reset_by_tms();
    dbg_select();
    dbg_run(`PG_DBG_OP_NOP, 32'h0, 32'h0, status, result);
    ok = (status == `PG_DBG_OK);
    check(ok, $sformatf("the debug module does not answer a NOP: STATUS %0d", status));
  endtask

  // one scan: the command goes in at Update-DR, the capture belongs to the last completed one
  task automatic dbg_scan(bit [3:0] op, bit [31:0] addr, bit [31:0] data, output dbg_capture_t captured);
    bit [127:0] out;
    dbg_last_capture_cycle = pg_tb_pkg::cycle;
    u_jtag.shift_dr_wide({60'h0, op, addr, data}, `PG_DBG_DR_W, out);
    captured.result = out[31:0];
    captured.status = out[33:32];
    captured.halted = out[41:34];
    captured.op = out[67:64];
    require(captured.status != 2'd2, $sformatf("debug capture with STATUS 2, which has no meaning: 0x%017h", out[67:0]));
    require(out[63:42] == '0, $sformatf("debug capture bits 63:42 not zero: 0x%017h", out[67:0]));
    require(captured.status != `PG_DBG_BUSY || captured.result == '0,
            $sformatf("RESULT 0x%08h while STATUS is BUSY", captured.result));
    for (int core = NUM_CORES; core < 8; core++)
      require(!captured.halted[core], $sformatf("HALTED bit of core %0d, which is not built", core));
  endtask

  // a command until it is taken, then NOP scans until it completes
  task automatic dbg_run(bit [3:0] op, bit [31:0] addr, bit [31:0] data, output bit [1:0] status,
                         output bit [31:0] result);
    dbg_capture_t captured;
    int polls;
    polls = 0;
    do begin
      dbg_scan(op, addr, data, captured);
      polls++;
    end while (captured.status == `PG_DBG_BUSY && polls < DBG_POLLS);
    status = `PG_DBG_BUSY;
    result = '0;
    if (captured.status == `PG_DBG_BUSY) begin
      fail($sformatf("debug OP %0d ADDR 0x%08h not taken: BUSY in %0d captures", op, addr, polls));
      return;
    end
    polls = 0;
    do begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      polls++;
    end while (captured.status == `PG_DBG_BUSY && polls < DBG_POLLS);
    if (captured.status == `PG_DBG_BUSY) begin
      fail($sformatf("debug OP %0d ADDR 0x%08h still BUSY after %0d captures", op, addr, polls));
      return;
    end
    check(captured.op == op, $sformatf("debug OP %0d ADDR 0x%08h: capture reports OP %0d", op, addr, captured.op));
    if (captured.status == `PG_DBG_ERROR || !(op inside {`PG_DBG_OP_NOP, `PG_DBG_OP_STATUS, `PG_DBG_OP_REG_READ,
                                                         `PG_DBG_OP_MEM_READ, `PG_DBG_OP_BP_READ}))
      check(captured.result == '0, $sformatf("debug OP %0d ADDR 0x%08h ended with STATUS %0d and RESULT 0x%08h, expected zero",
                                             op, addr, captured.status, captured.result));
    status = captured.status;
    result = captured.result;
    dbg_last = captured;
  endtask

  task automatic dbg_expect(bit [3:0] op, bit [31:0] addr, bit [31:0] data, bit [1:0] expected, string what,
                            output bit [31:0] result);
    bit [1:0] status;
    dbg_run(op, addr, data, status, result);
    check(status == expected, $sformatf("%s (OP %0d ADDR 0x%08h DATA 0x%08h): STATUS %0d, expected %0d", what, op,
                                        addr, data, status, expected));
  endtask

  task automatic dbg_expect_ok(bit [3:0] op, bit [31:0] addr, bit [31:0] data, string what);
    bit [31:0] result;
    dbg_expect(op, addr, data, `PG_DBG_OK, what, result);
  endtask

  task automatic dbg_expect_error(bit [3:0] op, bit [31:0] addr, bit [31:0] data, string what);
    bit [31:0] result;
    dbg_expect(op, addr, data, `PG_DBG_ERROR, what, result);
  endtask

  // NOP scans until the core's HALTED bit is set
  task automatic dbg_wait_halted(int core, string what, output bit ok);
    dbg_capture_t captured;
    ok = 0;
    for (int polls = 0; polls < DBG_HALT_POLLS; polls++) begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      if (captured.halted[core]) begin
        ok = 1;
        break;
      end
    end
    check(ok, $sformatf("%s: core %0d not halted within %0d captures", what, core, DBG_HALT_POLLS));
  endtask

  // Steps the model over the bundles the core issued. Every bundle must be the one the model
  // executes next, and none but the first (after a RESUME or STEP) may sit on an enabled
  // breakpoint. Returns the number of bundles.
  function automatic int sync_model(int core, bit first_exempt, string when);
    int count;
    bit exempt;
    count = 0;
    exempt = first_exempt;
    while (issued_pcs[core].size() > 0) begin
      bit [9:0] address;
      int breakpoint_index;
      address = issued_pcs[core].pop_front();
      if (!model.running[core]) begin
        fail($sformatf("%s: core %0d issued bundle %0d after the model halted at %0d", when, core, address,
                       model.pc[core]));
        issued_pcs[core].delete();
        break;
      end
      if (address != 10'(model.pc[core])) begin
        fail($sformatf("%s: core %0d issued bundle %0d, the model executes %0d next", when, core, address,
                       model.pc[core]));
        issued_pcs[core].delete();
        break;
      end
      breakpoint_index = model.debug_bp_match(core, int'(address));
      if (!exempt && breakpoint_index >= 0)
        fail($sformatf("%s: core %0d issued bundle %0d past enabled breakpoint %0d", when, core, address,
                       breakpoint_index));
      exempt = 0;
      model.step(core);
      count++;
    end
    return count;
  endfunction

  // the model core stops where the hardware did; a HALT operation has stopped it already
  function automatic void model_halted(int core);
    if (model.running[core]) model.debug_halt(core);
  endfunction

  // STATUS of a halted core against the model
  task automatic dbg_check_halt(int core, int reason, int breakpoint_index, string when);
    bit [31:0] result;
    dbg_expect(`PG_DBG_OP_STATUS, dbg_core_addr(core), 32'h0, `PG_DBG_OK, {when, ", STATUS"}, result);
    check(result[9:0] == 10'(model.pc[core]) && result[19:16] == `PG_ST_HALTED && !result[20] && result[21],
          $sformatf("%s: core %0d STATUS 0x%08h, expected halted (state 9) at PC %0d", when, core, result,
                    model.pc[core]));
    check(result[23:22] == 2'(reason), $sformatf("%s: core %0d halt reason %0d, expected %0d", when, core,
                                                 result[23:22], reason));
    if (reason == `PG_HALT_BREAKPOINT)
      check(result[25:24] == 2'(breakpoint_index), $sformatf("%s: core %0d stopped by breakpoint %0d, expected %0d",
                                                             when, core, result[25:24], breakpoint_index));
  endtask

  // register reads of whole spaces, one command per scan: each capture carries the previous
  // command's result
  task automatic dbg_compare_registers(int core, bit general, string when);
    int spaces[$];
    int indices[$];
    dbg_capture_t captured;
    int wrong;
    if (general) for (int index = 0; index < NUM_REGS; index++) begin
      spaces.push_back(int'(`PG_DBG_SPACE_GPR));
      indices.push_back(index);
    end
    for (int index = 0; index < 8; index++) begin
      spaces.push_back(int'(`PG_DBG_SPACE_PRED));
      indices.push_back(index);
    end
    for (int index = 0; index < 4; index++) begin
      spaces.push_back(int'(`PG_DBG_SPACE_ACC_LO));
      indices.push_back(index);
      spaces.push_back(int'(`PG_DBG_SPACE_ACC_HI));
      indices.push_back(index);
    end
    for (int index = 0; index <= int'(`PG_DBG_CTRL_BRANCHES); index++) begin
      spaces.push_back(int'(`PG_DBG_SPACE_CTRL));
      indices.push_back(index);
    end
    wrong = 0;
    for (int entry = 0; entry <= spaces.size(); entry++) begin
      int polls;
      polls = 0;
      do begin
        if (entry < spaces.size())
          dbg_scan(`PG_DBG_OP_REG_READ, dbg_reg_addr(core, spaces[entry], indices[entry]), 32'h0, captured);
        else dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
        polls++;
      end while (captured.status == `PG_DBG_BUSY && polls < DBG_POLLS);
      if (captured.status == `PG_DBG_BUSY) begin
        fail($sformatf("%s: register reads of core %0d stuck BUSY", when, core));
        return;
      end
      if (entry > 0) begin
        bit [31:0] expected;
        bit known;
        int space;
        int index;
        space = spaces[entry-1];
        index = indices[entry-1];
        void'(model.debug_reg_read(core, space, index, expected, known));
        if (captured.op != `PG_DBG_OP_REG_READ || captured.status != `PG_DBG_OK) begin
          fail($sformatf("%s: core %0d REG_READ space %0d index %0d ended with OP %0d STATUS %0d", when, core,
                         space, index, captured.op, captured.status));
          wrong++;
        end else if (known && captured.result != expected) begin
          fail($sformatf("%s: core %0d space %0d index %0d reads 0x%08h, model 0x%08h", when, core, space, index,
                         captured.result, expected));
          wrong++;
        end
      end
    end
    check(wrong == 0, $sformatf("%s: core %0d, %0d register reads of %0d differ from the model", when, core, wrong,
                                spaces.size()));
  endtask

  task automatic dbg_compare_register(int core, int space, int index, string when);
    bit [31:0] result;
    bit [31:0] expected;
    bit known;
    void'(model.debug_reg_read(core, space, index, expected, known));
    dbg_expect(`PG_DBG_OP_REG_READ, dbg_reg_addr(core, space, index), 32'h0, `PG_DBG_OK, when, result);
    if (known)
      check(result == expected, $sformatf("%s: core %0d space %0d index %0d reads 0x%08h, model 0x%08h", when, core,
                                          space, index, result, expected));
  endtask

  // A register write of the debug module, applied to the model. The core writes through unit
  // 0's write ports, which the retire monitor may see: such an entry must carry the written
  // value and is taken off the observed sequence, because it is no program write.
  task automatic dbg_write_register(int core, int space, int index, bit [31:0] value, string what);
    int count_before;
    bit [31:0] result;
    count_before = 0;
    case (space)
      int'(`PG_DBG_SPACE_GPR): count_before = observed_regs[core][index].size();
      int'(`PG_DBG_SPACE_PRED): count_before = observed_preds[core][index].size();
      int'(`PG_DBG_SPACE_ACC_LO), int'(`PG_DBG_SPACE_ACC_HI): count_before = observed_accs[core][index].size();
      default: ;
    endcase
    dbg_expect(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(core, space, index), value, `PG_DBG_OK, what, result);
    void'(model.debug_reg_write(core, space, index, value));
    case (space)
      int'(`PG_DBG_SPACE_GPR):
        while (observed_regs[core][index].size() > count_before)
          check(observed_regs[core][index].pop_back() == model.regs(core, index),
                $sformatf("%s: r%0d seen written with another value", what, index));
      int'(`PG_DBG_SPACE_PRED):
        while (observed_preds[core][index].size() > count_before)
          check(observed_preds[core][index].pop_back() == model.pred(core, index),
                $sformatf("%s: p%0d seen written with another value", what, index));
      int'(`PG_DBG_SPACE_ACC_LO), int'(`PG_DBG_SPACE_ACC_HI):
        while (observed_accs[core][index].size() > count_before)
          check(observed_accs[core][index].pop_back() == model.accumulator(core, index),
                $sformatf("%s: a%0d seen written with another value", what, index));
      default: ;
    endcase
  endtask

  task automatic dbg_bp_write(int core, int index, int address, bit enable);
    bit [31:0] data;
    data = {enable, 21'h0, 10'(address)};
    dbg_expect_ok(`PG_DBG_OP_BP_WRITE, dbg_core_addr(core) | 32'(index), data,
                  $sformatf("BP_WRITE core %0d breakpoint %0d", core, index));
    model.debug_bp_write(core, index, data);
  endtask

  task automatic dbg_check_breakpoints(int core, string when);
    for (int index = 0; index < `PG_NUM_BREAKPOINTS; index++) begin
      bit [31:0] result;
      dbg_expect(`PG_DBG_OP_BP_READ, dbg_core_addr(core) | 32'(index), 32'h0, `PG_DBG_OK,
                 $sformatf("%s: BP_READ core %0d breakpoint %0d", when, core, index), result);
      check(result == model.breakpoint[core][index],
            $sformatf("%s: core %0d breakpoint %0d reads 0x%08h, written 0x%08h", when, core, index, result,
                      model.breakpoint[core][index]));
    end
  endtask

  // memory access of the debug initiator against the model
  task automatic dbg_mem_read(bit [31:0] addr, string what);
    bit [31:0] result;
    bit [31:0] expected;
    bit known;
    int resp;
    resp = model.debug_mem_read(addr, expected, known);
    dbg_expect(`PG_DBG_OP_MEM_READ, addr, 32'h0, (resp == RESP_OKAY) ? `PG_DBG_OK : `PG_DBG_ERROR, what, result);
    if (resp == RESP_OKAY && known)
      check(result == expected, $sformatf("%s: MEM_READ 0x%08h gave 0x%08h, model 0x%08h", what, addr, result,
                                          expected));
  endtask

  task automatic dbg_mem_write(bit [31:0] addr, bit [31:0] data, string what);
    int resp;
    resp = model.debug_mem_write(addr, data);
    if (resp == RESP_OKAY) dbg_expect_ok(`PG_DBG_OP_MEM_WRITE, addr, data, what);
    else dbg_expect_error(`PG_DBG_OP_MEM_WRITE, addr, data, what);
  endtask

  // FW_INFO and FW_ADDR against the model's log
  task automatic dbg_check_firewall_log(string when);
    bit [31:0] info;
    bit [31:0] addr;
    reg_read(`PG_REG_FW_INFO, info);
    reg_read(`PG_REG_FW_ADDR, addr);
    if (model.fw_refusals == 0) begin
      check(!info[31] && info[15:8] == 0, $sformatf("%s: FW_INFO 0x%08h, expected no refusal", when, info));
      return;
    end
    check(info[31] && info[15:8] == 8'(model.fw_refusals) && info[4:0] == 5'(model.fw_last_initiator),
          $sformatf("%s: FW_INFO 0x%08h, expected VALID, %0d refusals, initiator %0d", when, info, model.fw_refusals,
                    model.fw_last_initiator));
    check(addr == model.fw_last_addr, $sformatf("%s: FW_ADDR 0x%08h, expected 0x%08h", when, addr,
                                                model.fw_last_addr));
  endtask

  // A test program on core 0 under a fault map that splits one bundle. Sections: straight code,
  // a taken branch with its two delay slots, the split bundle (two loads, the read-port mux of
  // operand a on the last unit faulty), a counted loop, a spin of three branches in which every
  // boundary lies in delay slots, and an exit that the test reaches by a PC write or START.
  int dbg_at_branch;
  int dbg_at_target;
  int dbg_at_split;
  int dbg_at_loop;
  int dbg_at_spin;
  int dbg_at_split_loop;
  int dbg_at_exit;
  int dbg_at_exit_loop;

  localparam int DBG_REG_STORE = 1;
  localparam int DBG_REG_DATA = 2;
  localparam int DBG_REG_EXT = 3;

  function automatic pg_program build_debug_program();
    pg_program prog;
    int index;
    prog = new(views[0]);
    prog.init_state();
    prog.load_constant(DBG_REG_STORE, STORE_AREA);
    prog.load_constant(DBG_REG_DATA, DATA_DST);
    prog.load_constant(DBG_REG_EXT, SCRATCH_AREA);
    prog.nops(2);
    void'(prog.add1(enc_addi(4, 4, 3)));
    void'(prog.add1(enc_addi(4, 4, 5)));

    prog.mark("taken branch");
    dbg_at_branch = prog.add2(enc_br(5), enc_movi(10, 1));
    void'(prog.add1(enc_movi(11, 1)));
    void'(prog.add1(enc_movi(12, 1)));
    void'(prog.add1(enc_movi(13, 99)));
    void'(prog.add1(enc_movi(13, 98)));
    dbg_at_target = prog.add1(enc_movi(14, 1));
    prog.nops(1);

    prog.mark("split bundle");
    index = prog.new_bundle();
    prog.put(index, NUM_UNITS - 2, enc_ldw(20, DBG_REG_DATA, 0));
    prog.put(index, NUM_UNITS - 1, enc_ldw(21, DBG_REG_DATA, 4));
    dbg_at_split = index;
    void'(prog.add1(enc_add(22, 20, 21)));
    prog.nops(1);

    prog.mark("counted loop");
    dbg_at_loop = prog.add1(enc_loop(0, 4, 4));
    prog.nops(2);
    void'(prog.add1(enc_addi(5, 5, 1)));
    void'(prog.add1(enc_addi(6, 6, 2)));
    prog.nops(1);

    prog.mark("spin");
    dbg_at_spin = prog.add2(enc_br(0), enc_addi(7, 7, 1));
    void'(prog.add2(enc_br(0), enc_addi(8, 8, 1)));
    void'(prog.add2(enc_br(0), enc_addi(9, 9, 1)));
    prog.nops(2);

    prog.mark("split loop");
    dbg_at_split_loop = prog.add1(enc_loop(0, 2000, 4));
    prog.nops(2);
    index = prog.new_bundle();
    prog.put(index, NUM_UNITS - 2, enc_ldw(20, DBG_REG_DATA, 8));
    prog.put(index, NUM_UNITS - 1, enc_ldw(21, DBG_REG_DATA, 12));
    void'(prog.add1(enc_addi(19, 19, 1)));
    index = prog.add1(enc_br(0));
    prog.put(index, 0, enc_br(dbg_at_spin - index));
    prog.nops(2);

    prog.mark("exit");
    dbg_at_exit = prog.add1(enc_movi(15, 7));
    dbg_at_exit_loop = prog.add1(enc_addi(24, 24, 1));
    void'(prog.add1(enc_addi(25, 25, 2)));
    void'(prog.add1(enc_mfsr(26, SR_EPC)));
    void'(prog.add1(enc_mfsr(27, SR_CAUSE)));
    void'(prog.add1(enc_accrd(28, 1, 0, 0, 0)));
    void'(prog.add1(with_pred(enc_addi(29, 29, 5), 7, 0)));
    void'(prog.add1(enc_stw(24, DBG_REG_STORE, 0)));
    void'(prog.add1(enc_stw(28, DBG_REG_STORE, 4)));
    void'(prog.add1(enc_stw(29, DBG_REG_EXT, 0)));
    void'(prog.add1(enc_stw(16, DBG_REG_EXT, 4)));
    prog.finish();
    return prog;
  endfunction

  // fault map of core 0 that splits the two-load bundle, in reroute-and-split mode
  function automatic void debug_fault_map();
    fault_sets_empty(0);
    fault_sets[0].add_mux(NUM_UNITS - 1, `PG_OPERAND_A, 32'hFFFF_FFFF, 32'h0000_0010);
  endfunction

  // core 0 alone runs the program; the others stay idle
  function automatic void debug_image();
    pg_task_image image;
    images.delete();
    image = new(0);
    fill_data(image, 64, 32'hDB60 + NUM_UNITS);
    image.take(build_debug_program());
    image.req[3] = 1'b1;
    images.push_back(image);
  endfunction

  // boot through the task registers, like boot_cluster, with the cores halted and no boot
  // running for the debug commands given by the caller between reset and CTRL.BOOT
  task automatic debug_boot_prepare(output bit ok);
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    configure_repair();
    dbg_open(ok);
  endtask

  task automatic debug_boot_start();
    foreach (images[task_index]) begin
      for (int word = 0; word < 8; word++)
        reg_write(`PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * task_index + 4 * word, task_word(task_index, word));
      model.set_task(task_index, task_word(task_index, 0), task_word(task_index, 1), task_word(task_index, 2),
                     task_word(task_index, 3), task_word(task_index, 4), task_word(task_index, 5),
                     task_word(task_index, 6));
    end
    reg_write(`PG_REG_NUM_TASKS, 32'(images.size()));
    reg_write(`PG_REG_CTRL, 32'h1);
    model.boot_from_registers(images.size());
  endtask

  task automatic debug_boot_wait(output bit ok);
    wait_boot_done(ok);
    model.fw_boot_running = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) model.fw_core_halted[core] = !model.running[core];
  endtask
