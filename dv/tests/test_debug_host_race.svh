  // A debug starter of a halted core (RESUME, STEP, a PC write, or CTRL.START written by the debug
  // module's memory path) against a host REPAIR_CTRL write of the same core. The host write is
  // presented at swept offsets from the Update-DR of the starter's DEBUG scan, and exactly one of
  // the two may take effect. Points of one sweep run on every core in turn, so that the host runs
  // of a batch overlap.
  localparam int HOST_RACE_RESUME = 0;
  localparam int HOST_RACE_STEP = 1;
  localparam int HOST_RACE_REG_WRITE = 2;
  localparam int HOST_RACE_START = 3;

  localparam bit [31:0] HOST_RACE_SELFTEST = 32'h1;
  localparam bit [31:0] HOST_RACE_REBIND = 32'h2;
  localparam bit [3:0] HOST_RACE_SELFTEST_DONE = 4'b0010;
  localparam bit [3:0] HOST_RACE_REBIND_DONE = 4'b0100;

  localparam int HOST_RACE_OUTCOME_FAIL = 0;
  localparam int HOST_RACE_OUTCOME_HOST = 1;
  localparam int HOST_RACE_OUTCOME_STARTER = 2;
  localparam int HOST_RACE_OUTCOME_SEQUENCE = 3;

  // program: MOVI, HALT at bundle 2, then block A from bundle 3 and block B from bundle 40,
  // each setting its own base and value and storing 24 counted words
  localparam int HOST_RACE_WORDS = 24;
  localparam int HOST_RACE_LOOP = 400;
  localparam int HOST_RACE_FIRST_HALT_PC = 3;
  localparam int HOST_RACE_A_START = 3;
  localparam int HOST_RACE_B_START = 40;
  localparam int HOST_RACE_A_BASE = 'h3000;
  localparam int HOST_RACE_B_BASE = 'h3100;
  localparam int HOST_RACE_STORE_OFFSET = 'h100;
  localparam bit [31:0] HOST_RACE_A_VALUE = 32'h5A00;
  localparam bit [31:0] HOST_RACE_B_VALUE = 32'h6B00;
  localparam int HOST_RACE_IMAGE_BUNDLES = `PG_PTCM_DEPTH;
  localparam int HOST_RACE_PROGRAM_BUNDLES = 80;
  localparam bit [31:0] HOST_RACE_CHAIN = SCRATCH_AREA + 32'h3_8000;
  localparam bit [31:0] HOST_RACE_IMAGE = SCRATCH_AREA + 32'h4_0000;
  localparam bit [31:0] HOST_RACE_IMAGE_STRIDE = 32'h8000;

  localparam int HOST_RACE_RUN_LIMIT = 300000;
  localparam int HOST_RACE_HALT_LIMIT = 20000;
  localparam int HOST_RACE_MIN_OFFSETS = 40;

  int host_race_a_end;
  int host_race_b_end;
  int host_race_update_lead;
  bit host_race_reload[NUM_CORES];

  // TAP state follower, IEEE 1149.1 encoding of the states by name order
  localparam int TAP_RESET = 0;
  localparam int TAP_IDLE = 1;
  localparam int TAP_SELECT_DR = 2;
  localparam int TAP_CAPTURE_DR = 3;
  localparam int TAP_SHIFT_DR = 4;
  localparam int TAP_EXIT1_DR = 5;
  localparam int TAP_PAUSE_DR = 6;
  localparam int TAP_EXIT2_DR = 7;
  localparam int TAP_UPDATE_DR = 8;
  localparam int TAP_SELECT_IR = 9;
  localparam int TAP_CAPTURE_IR = 10;
  localparam int TAP_SHIFT_IR = 11;
  localparam int TAP_EXIT1_IR = 12;
  localparam int TAP_PAUSE_IR = 13;
  localparam int TAP_EXIT2_IR = 14;
  localparam int TAP_UPDATE_IR = 15;

  int host_race_tap_state = TAP_RESET;
  longint unsigned host_race_update_cycle = 0;
  int host_race_update_count = 0;

  function automatic int host_race_tap_next(int state, bit tms);
    case (state)
      TAP_RESET: return tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE: return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR: return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR: return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR: return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR: return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR: return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR: return tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR: return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR: return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR: return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default: return tms ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  endfunction

  always @(posedge jtag_tck or negedge jtag_trst_n) begin
    if (jtag_trst_n !== 1'b1) host_race_tap_state <= TAP_RESET;
    else host_race_tap_state <= host_race_tap_next(host_race_tap_state, jtag_tms === 1'b1);
  end

  // the register takes the shifted word on the falling edge of TCK in Update-DR
  always @(negedge jtag_tck) begin
    if (host_race_tap_state == TAP_UPDATE_DR) begin
      host_race_update_cycle = pg_tb_pkg::cycle;
      host_race_update_count++;
    end
  end

  // the REPAIR_CTRL write at the host port, in the cycle numbers that clocked blocks see
  bit [31:0] host_race_watch_addr = 32'hFFFF_FFFF;
  longint unsigned host_race_present = 0;
  longint unsigned host_race_aw_taken = 0;
  longint unsigned host_race_w_taken = 0;
  longint unsigned host_race_b_taken = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && axil_awvalid === 1'b1 && axil_awaddr === host_race_watch_addr) begin
      if (host_race_present == 0) host_race_present = pg_tb_pkg::cycle;
      if (axil_awready === 1'b1 && host_race_aw_taken == 0) host_race_aw_taken = pg_tb_pkg::cycle;
    end
    if (rst_n === 1'b1 && host_race_present != 0 && host_race_w_taken == 0 && axil_wvalid === 1'b1 &&
        axil_wready === 1'b1)
      host_race_w_taken = pg_tb_pkg::cycle;
    if (rst_n === 1'b1 && host_race_w_taken != 0 && host_race_b_taken == 0 && axil_bvalid === 1'b1 &&
        axil_bready === 1'b1)
      host_race_b_taken = pg_tb_pkg::cycle;
  end

  // the starter at the core's debug inputs, and the core leaving halt and halting again. These
  // only order a case in which both sides took effect.
  bit host_race_armed[NUM_CORES];
  longint unsigned host_race_arrived[NUM_CORES];
  longint unsigned host_race_reg_done[NUM_CORES];
  longint unsigned host_race_left[NUM_CORES];
  longint unsigned host_race_back[NUM_CORES];
  longint unsigned host_race_selftest[NUM_CORES];

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_host_race
    always @(posedge clk) begin
      if (rst_n === 1'b1 && host_race_armed[core]) begin
        if (host_race_arrived[core] == 0 &&
            (dut.g_core[core].u_core.dbg_resume === 1'b1 || dut.g_core[core].u_core.dbg_step === 1'b1 ||
             dut.g_core[core].u_core.dbg_reg_valid === 1'b1))
          host_race_arrived[core] = pg_tb_pkg::cycle;
        if (host_race_reg_done[core] == 0 && dut.g_core[core].u_core.dbg_reg_done === 1'b1)
          host_race_reg_done[core] = pg_tb_pkg::cycle;
        if (host_race_left[core] == 0 && dut.g_core[core].u_core.core_halted === 1'b0)
          host_race_left[core] = pg_tb_pkg::cycle;
        else if (host_race_left[core] != 0 && host_race_back[core] == 0 &&
                 dut.g_core[core].u_core.core_halted === 1'b1)
          host_race_back[core] = pg_tb_pkg::cycle;
        if (host_race_selftest[core] == 0 && dut.g_core[core].u_core.selftest_busy === 1'b1)
          host_race_selftest[core] = pg_tb_pkg::cycle;
      end
    end
  end

  typedef struct {
    int              core;
    int              starter;
    bit [31:0]       kind;
    int              offset;
    bit              ready;
    bit [31:0]       status_before;
    bit [31:0]       bundles_before;
    bit [1:0]        write_resp;
    bit [31:0]       status_after_write;
    longint unsigned update_cycle;
    longint unsigned present;
    longint unsigned accepted;
    longint unsigned answered;
    longint unsigned selftest;
    bit              taken;
    bit [1:0]        command_status;
    longint unsigned arrived;
    longint unsigned reg_done;
    longint unsigned left;
    longint unsigned back;
    int              outcome;
    bit              effect;
    bit [31:0]       run_cycles;
  } host_race_point_t;

  function automatic string host_race_starter_name(int starter);
    case (starter)
      HOST_RACE_RESUME: return "RESUME";
      HOST_RACE_STEP: return "STEP";
      HOST_RACE_REG_WRITE: return "REG_WRITE of PC";
      default: return "CTRL.START by MEM_WRITE";
    endcase
  endfunction

  function automatic string host_race_kind_name(bit [31:0] kind);
    return (kind == HOST_RACE_SELFTEST) ? "SELFTEST" : "REBIND";
  endfunction

  function automatic string host_race_where(host_race_point_t point);
    return $sformatf("%s against REPAIR_CTRL.%s, core %0d, offset %0d", host_race_starter_name(point.starter),
                     host_race_kind_name(point.kind), point.core, point.offset);
  endfunction

  function automatic bit [31:0] host_race_dtcm(int core, int offset);
    return `PG_ADDR_DTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT) + 32'(offset);
  endfunction

  // a block that sets its base and first value, stores 24 counted words, and halts, after a
  // counted loop that keeps the core running for a while when long is set; returns the PC
  // that the debug module reports after its HALT
  function automatic int host_race_block(pg_program prog, int base, bit [31:0] value, bit long);
    void'(prog.add2(enc_movi(10, base), enc_movi(11, int'(value))));
    prog.nops(1);
    for (int word = 0; word < HOST_RACE_WORDS; word++)
      void'(prog.add2(enc_stw(11, 10, HOST_RACE_STORE_OFFSET + 4 * word), enc_addi(11, 11, 1)));
    if (long) begin
      void'(prog.add1(enc_loop(0, HOST_RACE_LOOP, 3)));
      prog.nops(3);
    end
    return prog.add1(enc_halt()) + 1;
  endfunction

  function automatic pg_program host_race_program(int core);
    pg_program prog;
    prog = new(views[core]);
    void'(prog.add1(enc_movi(11, 'h1234)));
    prog.nops(1);
    void'(prog.add1(enc_halt()));
    host_race_a_end = host_race_block(prog, HOST_RACE_A_BASE, HOST_RACE_A_VALUE, 1);
    prog.nops(HOST_RACE_B_START - prog.size());
    host_race_b_end = host_race_block(prog, HOST_RACE_B_BASE, HOST_RACE_B_VALUE, 0);
    prog.nops(2);
    return prog;
  endfunction

  // the program and NOP bundles up to the whole program TCM, in external memory
  function automatic void host_race_image(int core);
    pg_program prog;
    bit [31:0] image;
    prog = host_race_program(core);
    image = HOST_RACE_IMAGE + HOST_RACE_IMAGE_STRIDE * core;
    if (prog.size() > HOST_RACE_PROGRAM_BUNDLES) $fatal(1, "debug_host_race: program of %0d bundles", prog.size());
    foreach (prog.bundles[index]) begin
      string reason;
      reason = model.check_bundle(core, prog.bundles[index]);
      if (reason != "")
        fail($sformatf("test program of core %0d, bundle %0d is illegal (%s): %s", core, index, reason,
                       disasm_bundle(prog.bundles[index], NUM_UNITS)));
    end
    for (int index = 0; index < HOST_RACE_IMAGE_BUNDLES; index++)
      for (int slot = 0; slot < 8; slot++)
        ext_write32(image + 32'(32 * index + 4 * slot),
                    (index < prog.size() && slot < NUM_UNITS) ? prog.bundles[index][32*slot+:32] : 32'h0);
  endfunction

  // one descriptor from the image into the core's program TCM
  task automatic host_race_load(int core, int bundles, output bit ok);
    bit [31:0] chain;
    bit [31:0] status;
    longint unsigned start;
    chain = HOST_RACE_CHAIN + 32'(16 * core);
    ext_write32(chain, HOST_RACE_IMAGE + HOST_RACE_IMAGE_STRIDE * core);
    ext_write32(chain + 4, `PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT));
    ext_write32(chain + 8, 32'(32 * bundles));
    ext_write32(chain + 12, 32'h0);
    reg_write(xfer_reg(core, `PG_XFER_DESC), chain);
    reg_write(xfer_reg(core, `PG_XFER_CTRL), 32'h1);
    start = pg_tb_pkg::cycle;
    status = 32'h1;
    while (status[`PG_XFER_STATUS_BUSY] && pg_tb_pkg::cycle - start < 100000) begin
      repeat (16) @(posedge clk);
      reg_read(xfer_reg(core, `PG_XFER_STATUS), status);
    end
    ok = status[3:0] == 4'b0010;
    check(ok, $sformatf("XFER_%0d STATUS 0x%02h after loading %0d bundles, expected DONE alone", core, status,
                        bundles));
  endtask

  task automatic host_race_state(int core, output bit [31:0] state);
    reg_read(core_reg(core, `PG_CORE_STATE), state);
  endtask

  task automatic host_race_wait_halted(int core, int limit, output bit ok, output bit [31:0] state);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    host_race_state(core, state);
    while (!state[5] && pg_tb_pkg::cycle - start < limit) begin
      repeat (8) @(posedge clk);
      host_race_state(core, state);
    end
    ok = state[5];
  endtask

  task automatic host_race_wait_idle(int core, output bit ok, output bit [31:0] status);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), status);
    while (status[0] && pg_tb_pkg::cycle - start < HOST_RACE_RUN_LIMIT) begin
      repeat (16) @(posedge clk);
      reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), status);
    end
    ok = !status[0];
  endtask

  // a debug command that must end OK, with its RESULT
  task automatic host_race_debug(bit [3:0] op, bit [31:0] addr, bit [31:0] data, string what,
                                 output bit [31:0] result);
    dbg_expect(op, addr, data, `PG_DBG_OK, what, result);
  endtask

  task automatic host_race_status(int core, string what, output bit [31:0] result);
    host_race_debug(`PG_DBG_OP_STATUS, dbg_core_addr(core), 32'h0, {what, ", STATUS"}, result);
  endtask

  // words of both blocks through the host window, block A first
  task automatic host_race_read_words(int core, output bit [31:0] words[2*HOST_RACE_WORDS],
                                      output bit [1:0] resps[2*HOST_RACE_WORDS]);
    for (int index = 0; index < 2 * HOST_RACE_WORDS; index++)
      window_read(host_race_dtcm(core, host_race_word_offset(index)), words[index], resps[index]);
  endtask

  function automatic int host_race_word_offset(int index);
    return ((index < HOST_RACE_WORDS) ? HOST_RACE_A_BASE : HOST_RACE_B_BASE) + HOST_RACE_STORE_OFFSET +
        4 * (index % HOST_RACE_WORDS);
  endfunction

  // words that differ from the block that ran from block_start, the other block and a block
  // that did not run reading zero
  function automatic int host_race_wrong_words(bit [31:0] words[2*HOST_RACE_WORDS], bit [1:0] resps[2*HOST_RACE_WORDS],
                                               int block_start, output string first);
    int wrong;
    wrong = 0;
    first = "";
    for (int index = 0; index < 2 * HOST_RACE_WORDS; index++) begin
      bit [31:0] expected;
      bit ran;
      ran = block_start == ((index < HOST_RACE_WORDS) ? HOST_RACE_A_START : HOST_RACE_B_START);
      expected = ran ? ((index < HOST_RACE_WORDS) ? HOST_RACE_A_VALUE : HOST_RACE_B_VALUE) +
          32'(index % HOST_RACE_WORDS) : 32'h0;
      if (resps[index] != RESP_OKAY_CODE || words[index] != expected) begin
        if (wrong == 0)
          first = $sformatf("data TCM 0x%04h reads 0x%08h (response %0d), expected 0x%08h", host_race_word_offset(index),
                            words[index], resps[index], expected);
        wrong++;
      end
    end
    return wrong;
  endfunction

  // words of one block that hold the value its run stores
  function automatic int host_race_stored(bit [31:0] words[2*HOST_RACE_WORDS], int block);
    int count;
    count = 0;
    for (int word = 0; word < HOST_RACE_WORDS; word++)
      if (words[block * HOST_RACE_WORDS + word] == ((block == 0) ? HOST_RACE_A_VALUE : HOST_RACE_B_VALUE) + 32'(word))
        count++;
    return count;
  endfunction

  // cleared by the backdoor with their check bits, as setup of the next point
  task automatic host_race_clear_words(int core);
    for (int index = 0; index < 2 * HOST_RACE_WORDS; index++)
      backdoor_write(core, host_race_word_offset(index), {hsiao_check(32'h0), 32'h0});
  endtask

  // core halted after its first HALT, words cleared, the kind's and the starter's registers set,
  // REPAIR_STATUS and BUNDLES noted
  task automatic host_race_prepare(inout host_race_point_t point);
    bit ok;
    bit [31:0] state;
    int core;
    core = point.core;
    point.ready = 0;

    // from a failed point: the host run ended and the core halted
    host_race_wait_idle(core, ok, state);
    check(ok, $sformatf("%s: REPAIR_STATUS 0x%0h, a host run still BUSY before the point", host_race_where(point),
                        state));
    if (!ok) return;
    host_race_state(core, state);
    if (!state[5]) begin
      reg_write(core_reg(core, `PG_CORE_CTRL), 32'h2);
      host_race_wait_halted(core, HOST_RACE_HALT_LIMIT, ok, state);
      check(ok, $sformatf("%s: core not halted by CTRL.HALT before the point, STATE 0x%02h", host_race_where(point),
                          state));
      if (!ok) return;
    end
    if (host_race_reload[core]) begin
      host_race_load(core, HOST_RACE_PROGRAM_BUNDLES, ok);
      if (!ok) return;
      host_race_reload[core] = 0;
    end
    host_race_clear_words(core);

    // bundles 0 to 2
    issued_pcs[core].delete();
    reg_write(core_reg(core, `PG_CORE_ENTRY), 32'h0);
    reg_write(core_reg(core, `PG_CORE_CTRL), 32'h1);
    repeat (4) @(posedge clk);
    host_race_wait_halted(core, HOST_RACE_HALT_LIMIT, ok, state);
    ok = ok && state[3:0] == `PG_ST_HALTED && issued_pcs[core].size() inside {[2:3]} && issued_pcs[core][0] == 10'd0 &&
        issued_pcs[core][issued_pcs[core].size() - 1] <= 10'd2;
    check(ok, $sformatf("%s: after START at bundle 0, STATE 0x%02h and %0d bundles issued, expected halted after bundle 2",
                        host_race_where(point), state, issued_pcs[core].size()));
    if (!ok) return;
    issued_pcs[core].delete();

    if (point.kind == HOST_RACE_REBIND)
      reg_write(repair_reg(core, `PG_REP_REBIND_LEN), 32'(HOST_RACE_IMAGE_BUNDLES));
    if (point.starter == HOST_RACE_START) reg_write(core_reg(core, `PG_CORE_ENTRY), 32'(HOST_RACE_A_START));
    reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), point.status_before);
    reg_read(core_reg(core, `PG_CORE_BUNDLES), point.bundles_before);
    point.ready = 1;
  endtask

  function automatic bit [3:0] host_race_op(int starter);
    case (starter)
      HOST_RACE_RESUME: return `PG_DBG_OP_RESUME;
      HOST_RACE_STEP: return `PG_DBG_OP_STEP;
      HOST_RACE_REG_WRITE: return `PG_DBG_OP_REG_WRITE;
      default: return `PG_DBG_OP_MEM_WRITE;
    endcase
  endfunction

  function automatic bit [31:0] host_race_addr(int starter, int core);
    case (starter)
      HOST_RACE_REG_WRITE: return dbg_reg_addr(core, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC);
      HOST_RACE_START: return `PG_ADDR_CSR_BASE + core_reg(core, `PG_CORE_CTRL);
      default: return dbg_core_addr(core);
    endcase
  endfunction

  function automatic bit [31:0] host_race_data(int starter);
    case (starter)
      HOST_RACE_REG_WRITE: return 32'(HOST_RACE_B_START);
      HOST_RACE_START: return 32'h1;
      default: return 32'h0;
    endcase
  endfunction

  // the starter's DEBUG scan begins half a nanosecond after a clk edge, and the REPAIR_CTRL write
  // is presented offset cycles after the first clk edge that follows the scan's Update-DR
  task automatic host_race_meet(inout host_race_point_t point);
    longint unsigned now;
    longint unsigned scan_cycle;
    longint unsigned target;
    longint lead;
    int core;
    core = point.core;
    host_race_armed[core] = 1'b0;
    host_race_arrived[core] = 0;
    host_race_reg_done[core] = 0;
    host_race_left[core] = 0;
    host_race_back[core] = 0;
    host_race_selftest[core] = 0;
    host_race_present = 0;
    host_race_aw_taken = 0;
    host_race_w_taken = 0;
    host_race_b_taken = 0;
    host_race_watch_addr = repair_reg(core, `PG_REP_REPAIR_CTRL);

    @(posedge clk);
    now = pg_tb_pkg::cycle;
    lead = 4 - longint'(host_race_update_lead) - longint'(point.offset);
    if (lead < 4) lead = 4;
    scan_cycle = now + longint'(lead);
    target = scan_cycle + longint'(host_race_update_lead) + longint'(point.offset);
    host_race_armed[core] = 1'b1;
    fork
      begin
        dbg_capture_t captured;
        int polls;
        while (pg_tb_pkg::cycle < scan_cycle) @(posedge clk);
        #0.5ns;
        dbg_scan(host_race_op(point.starter), host_race_addr(point.starter, core), host_race_data(point.starter),
                 captured);
        point.update_cycle = host_race_update_cycle;
        point.taken = captured.status != `PG_DBG_BUSY;
        polls = 0;
        do begin
          dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
          polls++;
        end while (captured.status == `PG_DBG_BUSY && polls < DBG_POLLS);
        point.command_status = captured.status;
        check(captured.status != `PG_DBG_BUSY && captured.op == host_race_op(point.starter),
              $sformatf("%s: the command ended with OP %0d STATUS %0d after %0d captures", host_race_where(point),
                        captured.op, captured.status, polls));
      end
      begin
        longint unsigned issued;
        longint unsigned answered;
        while (pg_tb_pkg::cycle < target - 1) @(posedge clk);
        u_host.direct_write(host_race_watch_addr, point.kind, 4'hF, 64, point.write_resp, issued, answered);
        u_host.direct_idle();
        reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), point.status_after_write);
      end
    join
    host_race_armed[core] = 1'b0;
    point.present = host_race_present;
    point.accepted = (host_race_aw_taken > host_race_w_taken) ? host_race_aw_taken : host_race_w_taken;
    point.answered = host_race_b_taken;
    point.selftest = host_race_selftest[core];
    point.arrived = host_race_arrived[core];
    point.reg_done = host_race_reg_done[core];
    point.left = host_race_left[core];
    point.back = host_race_back[core];
    check(point.taken, $sformatf("%s: the starter's scan captured BUSY, so the command was not taken",
                                 host_race_where(point)));
    require(longint'(point.present) - longint'(point.update_cycle) == longint'(point.offset),
            $sformatf("test setup: %s: write presented %0d cycles after the Update-DR", host_race_where(point),
                      longint'(point.present) - longint'(point.update_cycle)));
  endtask

  function automatic string host_race_at(longint unsigned at, longint unsigned update_cycle);
    return (at == 0) ? "-" : $sformatf("%0d", longint'(at) - longint'(update_cycle));
  endfunction

  // cycles after the Update-DR
  function automatic string host_race_timeline(host_race_point_t point);
    return $sformatf({"write presented %s, accepted %s, answered %s with response %0d; starter at the core %s, ",
                      "core left halt %s, halted again %s, register access done %s; self-test unit busy from %s ",
                      "(cycles after the Update-DR)"},
                     host_race_at(point.present, point.update_cycle), host_race_at(point.accepted, point.update_cycle),
                     host_race_at(point.answered, point.update_cycle), point.write_resp,
                     host_race_at(point.arrived, point.update_cycle),
                     host_race_at(point.left, point.update_cycle), host_race_at(point.back, point.update_cycle),
                     host_race_at(point.reg_done, point.update_cycle),
                     host_race_at(point.selftest, point.update_cycle));
  endfunction

  // what the ports show once the host run and the starter have ended
  task automatic host_race_settle(inout host_race_point_t point);
    bit ok;
    bit [31:0] status;
    bit [31:0] state;
    bit [31:0] debug_status;
    bit [31:0] bundles;
    bit [31:0] words[2*HOST_RACE_WORDS];
    bit [1:0] resps[2*HOST_RACE_WORDS];
    bit [3:0] done_bit;
    bit busy_seen;
    bit host_effect;
    bit host_none;
    bit starter_effect;
    bit starter_none;
    bit ordered;
    int pc;
    int reason;
    int wrong;
    int resume_at;
    int end_pc;
    string first;
    string seen;
    string verdict;
    string where;
    int core;
    core = point.core;
    where = host_race_where(point);
    point.outcome = HOST_RACE_OUTCOME_FAIL;
    point.effect = 0;
    done_bit = (point.kind == HOST_RACE_SELFTEST) ? HOST_RACE_SELFTEST_DONE : HOST_RACE_REBIND_DONE;
    busy_seen = point.status_after_write[0];

    // the host run to its end, the core to its halt
    host_race_wait_idle(core, ok, status);
    check(ok, $sformatf("%s: REPAIR_STATUS 0x%0h, still BUSY %0d cycles on", where, status, HOST_RACE_RUN_LIMIT));
    if (!ok) return;
    host_race_wait_halted(core, HOST_RACE_HALT_LIMIT, ok, state);
    check(ok, $sformatf("%s: core not halted %0d cycles on, STATE 0x%02h", where, HOST_RACE_HALT_LIMIT, state));
    if (!ok) return;
    reg_read(core_reg(core, `PG_CORE_BUNDLES), bundles);
    host_race_status(core, where, debug_status);
    pc = int'(debug_status[9:0]);
    reason = int'(debug_status[23:22]);

    // which side took effect
    host_effect = busy_seen && point.write_resp == RESP_OKAY_CODE && status[3:0] == done_bit;
    host_none = !busy_seen && status == point.status_before &&
        (point.write_resp == RESP_OKAY_CODE || point.write_resp == RESP_DECERR_CODE);
    host_race_read_words(core, words, resps);
    case (point.starter)
      HOST_RACE_RESUME, HOST_RACE_START: begin
        wrong = host_race_wrong_words(words, resps, HOST_RACE_A_START, first);
        starter_effect = point.command_status == `PG_DBG_OK && pc == host_race_a_end && reason == `PG_HALT_OTHER &&
            wrong == 0;
        if (!starter_effect) wrong = host_race_wrong_words(words, resps, -1, first);
        starter_none = point.command_status == ((point.starter == HOST_RACE_START) ? `PG_DBG_OK : `PG_DBG_ERROR) &&
            pc == HOST_RACE_FIRST_HALT_PC && issued_pcs[core].size() == 0 && wrong == 0;
      end
      HOST_RACE_STEP: begin
        wrong = host_race_wrong_words(words, resps, -1, first);
        starter_effect = point.command_status == `PG_DBG_OK && pc == HOST_RACE_FIRST_HALT_PC + 1 &&
            reason == `PG_HALT_STEP && issued_pcs[core].size() == 1 && issued_pcs[core][0] == 10'(HOST_RACE_A_START) &&
            wrong == 0;
        starter_none = point.command_status == `PG_DBG_ERROR && pc == HOST_RACE_FIRST_HALT_PC &&
            issued_pcs[core].size() == 0 && wrong == 0;
      end
      default: begin
        wrong = host_race_wrong_words(words, resps, -1, first);
        starter_effect = point.command_status == `PG_DBG_OK && pc == HOST_RACE_B_START &&
            issued_pcs[core].size() == 0 && wrong == 0;
        starter_none = point.command_status == `PG_DBG_ERROR && pc == HOST_RACE_FIRST_HALT_PC &&
            issued_pcs[core].size() == 0 && wrong == 0;
      end
    endcase

    // both sides may take effect only one after the other. The write takes effect between the
    // acceptance of its beats and its response, so the starter must have ended at the core before
    // the response
    if (point.starter == HOST_RACE_REG_WRITE) ordered = point.reg_done != 0 && point.answered > point.reg_done;
    else ordered = point.back != 0 && point.answered > point.back;

    seen = $sformatf({"REPAIR_STATUS 0x%0h after the write (response %0d), 0x%0h at the end (0x%0h before), ",
                      "command STATUS %0d, PC %0d, halt reason %0d, STATE 0x%02h, %0d bundles issued, ",
                      "BUNDLES %0d to %0d, words stored by block A %0d and by block B %0d of %0d each%s; %s"},
                     point.status_after_write, point.write_resp, status, point.status_before, point.command_status,
                     pc, reason, state, issued_pcs[core].size(), point.bundles_before, bundles,
                     host_race_stored(words, 0), host_race_stored(words, 1), HOST_RACE_WORDS,
                     (first == "") ? "" : {", first word not left zero: ", first}, host_race_timeline(point));
    if (host_effect && starter_none) point.outcome = HOST_RACE_OUTCOME_HOST;
    else if (host_none && starter_effect) point.outcome = HOST_RACE_OUTCOME_STARTER;
    else if (host_effect && starter_effect && ordered) point.outcome = HOST_RACE_OUTCOME_SEQUENCE;
    point.effect = starter_effect;
    if (host_effect && starter_effect) verdict = "both took effect, the write answered before the starter ended at the core";
    else if (host_none && starter_none) verdict = "neither took effect";
    else if (!host_effect && !host_none) verdict = "REPAIR_STATUS fits neither a whole host run nor an ignored write";
    else verdict = "the starter took effect in part";
    check(point.outcome != HOST_RACE_OUTCOME_FAIL,
          $sformatf({"%s: %s; expected the host run alone (BUSY, %s, command %s, core halted at PC %0d, no word) ",
                     "or the starter alone (no BUSY, REPAIR_STATUS unchanged, command OK with its effect), seen %s"},
                    where, verdict, (point.kind == HOST_RACE_SELFTEST) ? "SELFTEST_DONE" : "REBIND_DONE",
                    (point.starter == HOST_RACE_START) ? "OK" : "ERROR", HOST_RACE_FIRST_HALT_PC, seen));
    if (point.outcome == HOST_RACE_OUTCOME_FAIL) begin
      host_race_reload[core] = 1;
      return;
    end
    if (point.outcome == HOST_RACE_OUTCOME_STARTER && point.starter == HOST_RACE_STEP)
      check(bundles == point.bundles_before + 1, $sformatf("%s: BUNDLES %0d after one STEP, %0d before", where,
                                                           bundles, point.bundles_before));
    note($sformatf("%s: %s; %s", where,
                   (point.outcome == HOST_RACE_OUTCOME_HOST) ? "host run won" :
                   (point.outcome == HOST_RACE_OUTCOME_STARTER) ? "starter won" : "starter ended, then the host run",
                   host_race_timeline(point)));
    if (point.outcome != HOST_RACE_OUTCOME_STARTER)
      reg_read(repair_reg(core, (point.kind == HOST_RACE_SELFTEST) ? `PG_REP_SELFTEST_CYCLES : `PG_REP_ENGINE_CYCLES),
               point.run_cycles);
    if (point.kind == HOST_RACE_REBIND && point.outcome != HOST_RACE_OUTCOME_STARTER) host_race_reload[core] = 1;

    // the rest of the program from where it halted; a self-test after a STEP may have changed the
    // registers that the stepped bundle set, so the block then starts again
    if (pc == host_race_a_end) return;
    resume_at = pc;
    if (point.outcome == HOST_RACE_OUTCOME_SEQUENCE && point.starter == HOST_RACE_STEP) begin
      host_race_debug(`PG_DBG_OP_REG_WRITE, dbg_reg_addr(core, `PG_DBG_SPACE_CTRL, `PG_DBG_CTRL_PC),
                      32'(HOST_RACE_A_START), {where, ", PC back to the block"}, debug_status);
      resume_at = HOST_RACE_A_START;
    end
    end_pc = (resume_at == HOST_RACE_B_START) ? host_race_b_end : host_race_a_end;
    host_race_debug(`PG_DBG_OP_RESUME, dbg_core_addr(core), 32'h0, {where, ", RESUME after the point"}, debug_status);
    repeat (4) @(posedge clk);
    host_race_wait_halted(core, HOST_RACE_HALT_LIMIT, ok, state);
    check(ok, $sformatf("%s: core not halted %0d cycles after the RESUME, STATE 0x%02h", where, HOST_RACE_HALT_LIMIT,
                        state));
    if (!ok) return;
    host_race_status(core, {where, ", after the RESUME"}, debug_status);
    host_race_read_words(core, words, resps);
    wrong = host_race_wrong_words(words, resps, (end_pc == host_race_b_end) ? HOST_RACE_B_START : HOST_RACE_A_START,
                                  first);
    check(debug_status[9:0] == 10'(end_pc) && debug_status[23:22] == `PG_HALT_OTHER && wrong == 0,
          $sformatf("%s: RESUME at PC %0d ran to PC %0d with halt reason %0d and %0d words wrong%s, expected PC %0d",
                    where, resume_at, debug_status[9:0], debug_status[23:22], wrong,
                    (first == "") ? "" : {" (", first, ")"}, end_pc));
  endtask

  // one batch of offsets, one core each; every race first, then every settle
  task automatic host_race_batch(int starter, bit [31:0] kind, int offsets[$], ref host_race_point_t results[$]);
    host_race_point_t points[$];
    foreach (offsets[index]) begin
      host_race_point_t point;
      point = '{default: 0};
      point.core = index;
      point.starter = starter;
      point.kind = kind;
      point.offset = offsets[index];
      host_race_prepare(point);
      if (point.ready) host_race_meet(point);
      points.push_back(point);
    end
    foreach (points[index]) begin
      if (points[index].ready) host_race_settle(points[index]);
      else host_race_reload[points[index].core] = 1;
      results.push_back(points[index]);
    end
  endtask

  task automatic host_race_run(int starter, bit [31:0] kind, int offsets[$], ref host_race_point_t results[$]);
    int batch[$];
    foreach (offsets[index]) begin
      batch.push_back(offsets[index]);
      if (batch.size() == NUM_CORES || index == offsets.size() - 1) begin
        host_race_batch(starter, kind, batch, results);
        batch.delete();
      end
    end
  endtask

  // a coarse sweep places the change from the host run to the starter, and the offsets around
  // it follow one cycle apart
  task automatic host_race_sweep(int starter, bit [31:0] kind);
    int coarse[$];
    int fine[$];
    int last_host;
    int first_starter;
    int low;
    int high;
    int host_wins;
    int starter_wins;
    int sequences;
    int failures;
    int offsets;
    int shortest;
    int longest;
    bit seen[int];
    host_race_point_t results[$];
    string name;
    name = $sformatf("%s against REPAIR_CTRL.%s", host_race_starter_name(starter), host_race_kind_name(kind));
    coarse = '{-1500, -700, -300, -120, -50, -20, 0, 20, 50, 120, 300};
    host_race_run(starter, kind, coarse, results);

    // the last offset before the first one at which the starter took effect
    first_starter = 1 << 30;
    foreach (results[index]) if (results[index].effect && results[index].offset < first_starter)
      first_starter = results[index].offset;
    last_host = -(1 << 30);
    foreach (results[index]) if (!results[index].effect && results[index].offset < first_starter &&
                                 results[index].offset > last_host)
      last_host = results[index].offset;
    if (first_starter == (1 << 30) || last_host == -(1 << 30)) begin
      last_host = -10;
      first_starter = 20;
      note($sformatf("%s: no change in the coarse sweep, so the fine sweep goes around the Update-DR", name));
    end else begin
      note($sformatf("%s: coarse change between offsets %0d and %0d", name, last_host, first_starter));
    end
    foreach (coarse[index]) seen[coarse[index]] = 1;
    low = last_host - 5;
    high = first_starter + 5;
    offsets = coarse.size();
    for (int offset = low; offset <= high; offset++) if (!seen.exists(offset)) offsets++;
    while (offsets < HOST_RACE_MIN_OFFSETS) begin
      high++;
      if (!seen.exists(high)) offsets++;
    end
    for (int offset = low; offset <= high; offset++) if (!seen.exists(offset)) fine.push_back(offset);
    note($sformatf("%s: fine sweep from offset %0d to %0d", name, low, high));
    host_race_run(starter, kind, fine, results);

    host_wins = 0;
    starter_wins = 0;
    sequences = 0;
    failures = 0;
    shortest = 0;
    longest = 0;
    foreach (results[index]) begin
      if (results[index].outcome == HOST_RACE_OUTCOME_HOST) begin
        if (shortest == 0 || int'(results[index].run_cycles) < shortest) shortest = int'(results[index].run_cycles);
        if (int'(results[index].run_cycles) > longest) longest = int'(results[index].run_cycles);
      end
      case (results[index].outcome)
        HOST_RACE_OUTCOME_HOST: host_wins++;
        HOST_RACE_OUTCOME_STARTER: starter_wins++;
        HOST_RACE_OUTCOME_SEQUENCE: sequences++;
        default: failures++;
      endcase
    end
    note($sformatf({"%s: %0d offsets, host run won %0d, starter won %0d, starter then host run %0d, failed %0d; ",
                    "the host runs that won took %0d to %0d cycles (%s)"}, name, results.size(), host_wins,
                   starter_wins, sequences, failures, shortest, longest,
                   (kind == HOST_RACE_SELFTEST) ? "SELFTEST_CYCLES" : "ENGINE_CYCLES"));
    check(results.size() >= HOST_RACE_MIN_OFFSETS, $sformatf("%s: %0d offsets swept", name, results.size()));
    check(host_wins > 0 && starter_wins > 0,
          $sformatf("%s: host run won at %0d offsets and the starter at %0d, so the sweep missed the meeting", name,
                    host_wins, starter_wins));
  endtask

  // Update-DR of a NOP scan begun as the races begin theirs
  task automatic host_race_calibrate();
    dbg_capture_t captured;
    longint unsigned scan_cycle;
    @(posedge clk);
    scan_cycle = pg_tb_pkg::cycle;
    #0.5ns;
    dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
    host_race_update_lead = int'(host_race_update_cycle - scan_cycle);
    note($sformatf("Update-DR %0d cycles after the scan begins", host_race_update_lead));
  endtask

  task automatic test_debug_host_race();
    bit ok;
    int starters[4];
    watchdog_limit = 4_000_000;
    starters = '{HOST_RACE_RESUME, HOST_RACE_STEP, HOST_RACE_REG_WRITE, HOST_RACE_START};

    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    dbg_open(ok);
    if (!ok) return;
    host_race_calibrate();
    for (int core = 0; core < NUM_CORES; core++) begin
      host_race_image(core);
      host_race_load(core, HOST_RACE_IMAGE_BUNDLES, ok);
      if (!ok) return;
      host_race_reload[core] = 0;
    end

    foreach (starters[index]) begin
      host_race_sweep(starters[index], HOST_RACE_SELFTEST);
      host_race_sweep(starters[index], HOST_RACE_REBIND);
    end
  endtask
