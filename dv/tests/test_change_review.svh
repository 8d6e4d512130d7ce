  // Review cases of the transfer abort, the repair port's rights and the MFSR of CYCLE. In the
  // abort cases a chain that the host starts on core 0's transfer controller before boot keeps
  // that controller busy, so core 0's own load waits behind it and the barrier stops core 0 with
  // the chain still running.

  localparam bit [31:0] CR_CHAIN = 32'h4060_0000;
  localparam bit [31:0] CR_SOURCE = 32'h4061_0000;
  localparam bit [31:0] CR_TARGET = 32'h4062_0000;
  localparam bit [31:0] CR_SECOND = 32'h4063_0000;
  localparam bit [31:0] CR_FMAP_0 = `PG_ADDR_CSR_BASE + `PG_REG_REPAIR_BASE;
  localparam int CR_LONG_WORDS = 4096;
  localparam int CR_BARRIER = 20000;

  // core 0's repair port on the AXI4 manager
  typedef struct {
    bit [31:0] addr;
    int beats;
  } cr_burst_t;

  cr_burst_t cr_bursts[$];
  int cr_responses;
  longint unsigned cr_last_response;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && axi_awvalid === 1'b1 && axi_awready === 1'b1 && axi_awid === 5'd8)
      cr_bursts.push_back('{axi_awaddr, int'(axi_awlen) + 1});
    if (rst_n === 1'b1 && axi_bvalid === 1'b1 && axi_bready === 1'b1 && axi_bid === 5'd8) begin
      cr_responses++;
      cr_last_response = pg_tb_pkg::cycle;
    end
  end

  function automatic void cr_clear_monitor();
    cr_bursts.delete();
    cr_responses = 0;
    cr_last_response = 0;
  endfunction

  function automatic void cr_descriptor(bit [31:0] addr, bit [31:0] source, bit [31:0] target, int length,
                                        bit [31:0] next);
    ext_write32(addr, source);
    ext_write32(addr + 4, target);
    ext_write32(addr + 8, 32'(length));
    ext_write32(addr + 12, next);
  endfunction

  function automatic void cr_fill(bit [31:0] addr, int words, bit [31:0] first);
    for (int index = 0; index < words; index++) ext_write32(addr + 32'(4 * index), first + 32'(index));
  endfunction

  function automatic int cr_tasks();
    return (NUM_CORES > 1) ? NUM_CORES - 1 : 1;
  endfunction

  // waits until the barrier has stopped core 0 and its abort has been sent
  task automatic cr_wait_barrier_end(string what, output bit ok);
    abort_wait_phase(2, what, ok);
    while (pg_tb_pkg::cycle < repair_boot_start + CR_BARRIER + 300) @(posedge clk);
  endtask

  // polls XFER_0 STATUS until the abort is complete. Every write of core 0's repair port must be
  // answered by then, and the abort must show within 34 cycles of the last owed response, so no
  // poll started later than that may still see it running
  task automatic cr_wait_aborted(string what, output bit ok);
    bit [31:0] status;
    longint unsigned start;
    longint unsigned poll;
    longint unsigned last_running;
    longint unsigned last_owed;
    int delay;
    delay = u_host.max_delay;
    u_host.max_delay = 0;
    start = pg_tb_pkg::cycle;
    status = '0;
    last_running = 0;
    while (!status[`PG_XFER_STATUS_ABORTED] && pg_tb_pkg::cycle - start < 200000) begin
      poll = pg_tb_pkg::cycle;
      reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
      if (!status[`PG_XFER_STATUS_ABORTED]) last_running = poll;
    end
    u_host.max_delay = delay;
    ok = status[`PG_XFER_STATUS_ABORTED];
    check(ok, $sformatf("%s: XFER_0 STATUS 0x%02h, the abort never completed", what, status));
    if (!ok) return;
    check(status[3:0] == 4'b1000 && status[5:4] == 2'b00,
          $sformatf("%s: XFER_0 STATUS 0x%02h at the end of the abort, expected ABORTED alone", what, status));
    check(cr_responses == cr_bursts.size(),
          $sformatf("%s: abort complete with %0d of %0d write bursts answered", what, cr_responses,
                    cr_bursts.size()));
    last_owed = cr_last_response;
    if (u_mem.slow_id == 5'd8 && u_mem.slow_answered > last_owed) last_owed = u_mem.slow_answered;
    note($sformatf("%s: last owed response at cycle %0d, STATUS still running at the poll of cycle %0d", what,
                   last_owed, last_running));
    check(last_running <= last_owed + 34,
          $sformatf("%s: STATUS polled at cycle %0d shows no ABORTED, %0d cycles after the last owed response", what,
                    last_running, last_running - last_owed));
  endtask

  // host writes to XFER_0 while boot runs are refused and logged, and change nothing
  task automatic cr_refused_xfer_writes(string what);
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] state;
    reg_read(`PG_REG_FW_INFO, value);
    reg_read(core_reg(0, `PG_CORE_STATE), state);
    note($sformatf("%s: core 0 STATE %0d, FW_INFO 0x%08h before the writes", what, state[3:0], value));
    reg_write(`PG_REG_FW_INFO, 32'h8000_0000);
    u_host.write32(xfer_reg(0, `PG_XFER_DESC), CR_SECOND, resp);
    check(resp == RESP_DECERR_CODE, $sformatf("%s: XFER_0 DESC written during boot answered %0d, expected DECERR", what,
                                              resp));
    u_host.write32(xfer_reg(0, `PG_XFER_CTRL), 32'h1, resp);
    check(resp == RESP_DECERR_CODE, $sformatf("%s: XFER_0 CTRL written during boot answered %0d, expected DECERR", what,
                                              resp));
    reg_read(xfer_reg(0, `PG_XFER_DESC), value);
    check(value == CR_CHAIN, $sformatf("%s: XFER_0 DESC 0x%08h after refused writes, expected 0x%08h", what, value,
                                       CR_CHAIN));
    reg_read(`PG_REG_FW_INFO, value);
    check(value[31] && value[4:0] == 5'd16 && value[15:8] == 8'd2,
          $sformatf("%s: FW_INFO 0x%08h, expected VALID, initiator 16 and two refusals", what, value));
    reg_read(`PG_REG_FW_ADDR, value);
    check(value == `PG_ADDR_CSR_BASE + xfer_reg(0, `PG_XFER_CTRL),
          $sformatf("%s: FW_ADDR 0x%08h, expected the CTRL write at 0x%08h", what, value,
                    `PG_ADDR_CSR_BASE + xfer_reg(0, `PG_XFER_CTRL)));
  endtask

  // an aborted run raises neither the done nor the error event of its controller
  task automatic cr_check_no_events(string what);
    bit [31:0] value;
    reg_read(`PG_REG_IRQ_PENDING, value);
    check(!value[`PG_IRQ_SRC_XFER_DONE] && !value[`PG_IRQ_SRC_XFER_ERROR],
          $sformatf("%s: IRQ_PENDING 0x%08h, an aborted chain raised a transfer event", what, value));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(!value[5], $sformatf("%s: IRQ_STATUS 0x%02h, bus error set by an aborted chain", what, value));
  endtask

  task automatic cr_clean_boot();
    bit ok;
    repair_setup();
    repair_tasks(cr_tasks(), '0);
    repair_boot(CFG_REBIND);
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask

  // CR-3, CR-5: the barrier falls into a write burst of the host's chain into external memory while
  // the write data channel is ready for 1% of cycles. The open burst is finished with byte
  // strobes clear, every burst is answered before ABORTED shows, and the host's XFER writes
  // during the drain are refused. Round 1 asserts rst_n during the drain instead
  task automatic test_cr_abort_write_burst();
    for (int round = 0; round < 2; round++) begin
      bit ok;
      bit [31:0] status;
      int strobed;
      int cleared;
      int beats;
      int issued;
      repair_setup();
      repair_tasks(cr_tasks(), '0);
      cr_fill(CR_SOURCE, CR_LONG_WORDS, 32'hA500_0000);
      cr_fill(CR_TARGET, CR_LONG_WORDS, 32'h5A00_0000);
      cr_descriptor(CR_CHAIN, CR_SOURCE, CR_TARGET, 4 * CR_LONG_WORDS, 32'h0);
      cr_clear_monitor();
      u_mem.channel_percent[1] = 1;
      model.repair_barrier_stop[0] = 1'b1;
      repair_boot(CFG_REBIND, 32'(CR_BARRIER), 32'h0, CR_CHAIN);
      cr_wait_barrier_end("barrier in the host's chain", ok);
      if (!ok) return;

      u_host.max_delay = 0;
      reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
      check(status[3:0] == 4'b0001, $sformatf("XFER_0 STATUS 0x%02h after the barrier, expected BUSY alone while the burst drains",
                                             status));
      cr_refused_xfer_writes("drain of the aborted chain");
      if (round == 1) begin
        check(cr_responses < cr_bursts.size(), "every write burst was answered before the reset, the drain was missed");
        abort_reset_now("while the host's aborted chain drains a write burst");
        cr_clean_boot();
        continue;
      end
      cr_wait_aborted("barrier in the host's chain", ok);
      if (!ok) return;
      repair_wait_done(ok);
      if (!ok) return;

      // written beats: a prefix with every strobe set, then the rest of the issued bursts with none
      strobed = 0;
      cleared = 0;
      beats = 0;
      foreach (u_mem.write_log[index]) begin
        bit [31:0] expected_addr;
        if (u_mem.write_log[index].id != 5'd8) continue;
        expected_addr = CR_TARGET + 32'(16 * beats);
        beats++;
        check(u_mem.write_log[index].addr == expected_addr,
              $sformatf("beat %0d of the chain at 0x%08h, expected 0x%08h", beats - 1, u_mem.write_log[index].addr,
                        expected_addr));
        if (u_mem.write_log[index].strb == 16'h0) begin
          cleared++;
        end else begin
          check(cleared == 0 && u_mem.write_log[index].strb == 16'hFFFF,
                $sformatf("beat %0d at 0x%08h with strobes 0x%04h after %0d beats with strobes clear", beats - 1,
                          u_mem.write_log[index].addr, u_mem.write_log[index].strb, cleared));
          strobed++;
        end
      end
      issued = 0;
      foreach (cr_bursts[index]) issued += cr_bursts[index].beats;
      note($sformatf("chain cut after %0d beats, %0d beats sent with strobes clear, %0d bursts", strobed, cleared,
                     cr_bursts.size()));
      check(cleared > 0, "the abort did not fall into a write burst, the case needs another barrier");
      check(beats == issued, $sformatf("%0d beats sent for %0d beats of issued bursts, an open burst was not finished",
                                       beats, issued));
      check(strobed < CR_LONG_WORDS / 4, "the chain ran to its end, the abort was not reached");
      for (int word = 0; word < CR_LONG_WORDS; word++) begin
        bit [31:0] expected;
        expected = (word < 4 * strobed) ? 32'hA500_0000 + 32'(word) : 32'h5A00_0000 + 32'(word);
        if (u_mem.read32(CR_TARGET + 32'(4 * word)) != expected) begin
          fail($sformatf("target word 0x%08h holds 0x%08h, expected 0x%08h", CR_TARGET + 32'(4 * word),
                         u_mem.read32(CR_TARGET + 32'(4 * word)), expected));
          break;
        end
      end
      abort_check_xfer(0, 32'h0, "host's chain stopped at the barrier");
      cr_check_no_events("host's chain stopped at the barrier");

      // how the guard's accesses share core 0's repair port with the running chain is not
      // specified, so whether the guard passed before the barrier is not checked (CR-3)
      begin
        bit [31:0] defect;
        reg_read(repair_reg(0, `PG_REP_DEFECT), defect);
        note($sformatf("core 0 DEFECT 0x%03h after the barrier stop, GUARD_PASS not checked", defect));
        model.plan_guard_pass[0] = defect[11];
      end
      repair_check_release();
    end
  endtask

  // CR-3, CR-5: the barrier falls while the host chain's last descriptor is being read, and that read
  // answers 40,000 cycles late. Nothing of the last descriptor's move may be written, and the
  // next phase waits for the read. Round 1 asserts rst_n while the read is owed
  task automatic test_cr_abort_last_descriptor();
    bit [31:0] last;
    last = CR_CHAIN + 32'h100;
    for (int round = 0; round < 2; round++) begin
      bit ok;
      bit [31:0] status;
      bit [31:0] coord;
      repair_setup();
      repair_tasks(cr_tasks(), '0);
      cr_fill(CR_SOURCE, 128, 32'hA600_0000);
      cr_fill(CR_TARGET, 64, 32'h5B00_0000);
      cr_fill(CR_SECOND, 64, 32'h5C00_0000);
      cr_descriptor(CR_CHAIN, CR_SOURCE, CR_TARGET, 256, last);
      cr_descriptor(last, CR_SOURCE + 32'h100, CR_SECOND, 256, 32'h0);
      cr_clear_monitor();
      u_mem.set_slow_line_once(last, 40000);
      model.repair_barrier_stop[0] = 1'b1;
      repair_boot(CFG_REBIND, 32'(CR_BARRIER), 32'h0, CR_CHAIN);
      cr_wait_barrier_end("barrier while the last descriptor is read", ok);
      if (!ok) return;
      check(u_mem.slow_accepted != 0 && u_mem.slow_id == 5'd8 && u_mem.slow_answered == 0,
            $sformatf("the last descriptor's read is not owed at the barrier (accepted %0d, id %0d, answered %0d)",
                      u_mem.slow_accepted, u_mem.slow_id, u_mem.slow_answered));
      repeat (2000) @(posedge clk);
      reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
      reg_read(`PG_REG_COORD, coord);
      check(status[3:0] == 4'b0001, $sformatf("XFER_0 STATUS 0x%02h while the descriptor read is owed, expected BUSY alone",
                                             status));
      check(coord[6:4] == 3'd2, $sformatf("COORD 0x%04h while the descriptor read is owed, expected PHASE 2", coord));
      if (round == 1) begin
        abort_reset_now("while the aborted chain's descriptor read is owed");
        cr_clean_boot();
        continue;
      end

      cr_wait_aborted("barrier while the last descriptor is read", ok);
      if (!ok) return;
      check(u_mem.slow_answered != 0, "the abort completed before the owed descriptor read was answered");
      repair_wait_done(ok);
      if (!ok) return;
      repeat (200) @(posedge clk);
      foreach (u_mem.write_log[index])
        if (u_mem.write_log[index].addr >= CR_SECOND && u_mem.write_log[index].addr < CR_SECOND + 32'h100) begin
          fail($sformatf("the aborted chain's last move wrote 0x%08h (id %0d, strobes 0x%04h)",
                         u_mem.write_log[index].addr, u_mem.write_log[index].id, u_mem.write_log[index].strb));
          break;
        end
      for (int word = 0; word < 64; word++) begin
        check(u_mem.read32(CR_TARGET + 32'(4 * word)) == 32'hA600_0000 + 32'(word),
              $sformatf("first move: target word %0d holds 0x%08h", word, u_mem.read32(CR_TARGET + 32'(4 * word))));
        if (u_mem.read32(CR_SECOND + 32'(4 * word)) != 32'h5C00_0000 + 32'(word)) begin
          fail($sformatf("last move's target word %0d holds 0x%08h after the abort", word,
                         u_mem.read32(CR_SECOND + 32'(4 * word))));
          break;
        end
      end
      abort_check_xfer(0, 32'h0, "chain stopped in its last descriptor read");
      cr_check_no_events("chain stopped in its last descriptor read");

      // the guard's read-back of the marker is answered only after the owed descriptor read,
      // because the port's responses come in order, so the guard cannot pass before the barrier
      model.plan_guard_pass[0] = 1'b0;
      repair_check_release();
    end
  endtask

  // CR-2, CR-4: the host's chain runs on core 0's repair port through self-test, guard and key, and its
  // last descriptor writes core 0's FMAP words while boot runs. The chain's own requests have the
  // host's rights, so that write is refused. Self-test, guard and key have the local phase's
  // rights, so the fault map, DIAG_DONE and GUARD_PASS come out as the model plans
  task automatic test_cr_host_chain_rights();
    bit ok;
    bit [31:0] value;
    bit [31:0] last;
    last = CR_CHAIN + 32'h100;
    repair_setup();
    repair_tasks(cr_tasks(), '0);
    cr_fill(CR_SOURCE, 1024, 32'hA700_0000);
    ext_write32(CR_SOURCE + 32'h1000, 32'h0000_0007);
    ext_write32(CR_SOURCE + 32'h1004, 32'h0000_0003);
    ext_write32(CR_SOURCE + 32'h1008, 32'h0000_0001);
    ext_write32(CR_SOURCE + 32'h100C, 32'h0000_0001);
    cr_descriptor(CR_CHAIN, CR_SOURCE, CR_TARGET, 4096, last);
    cr_descriptor(last, CR_SOURCE + 32'h1000, CR_FMAP_0, 16, 32'h0);
    cr_clear_monitor();
    u_mem.channel_percent[1] = 25;
    u_mem.set_slow_line_once(last, 30000);

    // the model learns the first move from its descriptor
    for (int beat = 0; beat < 256; beat++) begin
      axi_write_t expected;
      expected.addr = CR_TARGET + 32'(16 * beat);
      expected.strb = 16'hFFFF;
      for (int word = 0; word < 4; word++) begin
        expected.data[32*word+:32] = 32'hA700_0000 + 32'(4 * beat + word);
        model.ext_write32(expected.addr + 32'(4 * word), expected.data[32*word+:32]);
      end
      model.axi_writes[8].push_back(expected);
    end
    repair_boot(CFG_SELFTEST | CFG_REBIND, 32'h0, 32'h0, CR_CHAIN);

    repair_wait_done(ok);
    if (!ok) return;

    // self-test's sessions ended while the chain's last descriptor read was owed, so its fault-map
    // writes met the running chain on the port
    reg_read(repair_reg(0, `PG_REP_SELFTEST_CYCLES), value);
    note($sformatf("core 0 self-test took %0d cycles from boot start at %0d, the chain's descriptor read was answered at %0d",
                   value, repair_boot_start, u_mem.slow_answered));
    check(u_mem.slow_id == 5'd8 && u_mem.slow_answered != 0 && repair_boot_start + value < u_mem.slow_answered,
          "core 0's self-test did not end while the host's chain was running, the case was not reached");

    // the chain's FMAP write refused with the host's rights, and nothing else refused
    reg_read(`PG_REG_FW_INFO, value);
    check(value[31] && value[4:0] == 5'd8 && value[15:8] == 8'd1,
          $sformatf("FW_INFO 0x%08h, expected one refusal, of core 0's repair port", value));
    reg_read(`PG_REG_FW_ADDR, value);
    check(value == CR_FMAP_0, $sformatf("FW_ADDR 0x%08h, expected the chain's FMAP write at 0x%08h", value,
                                        CR_FMAP_0));
    reg_read(`PG_REG_IRQ_PENDING, value);
    check(value[`PG_IRQ_SRC_XFER_ERROR] && !value[`PG_IRQ_SRC_XFER_DONE],
          $sformatf("IRQ_PENDING 0x%08h, expected the transfer error event of the host's chain alone", value));
    check_diagnosis(0);
    repair_check_release();
    repair_compare();
  endtask

  // the host's chain ends with DONE early in boot, and core 0's self-test is held until the
  // barrier stops it. The abort then meets an idle controller, which changes nothing in STATUS
  task automatic test_cr_abort_idle();
    bit ok;
    bit [31:0] value;
    repair_setup();
    repair_tasks(cr_tasks(), '0);
    cr_fill(CR_SOURCE, 64, 32'hA800_0000);
    cr_descriptor(CR_CHAIN, CR_SOURCE, CR_TARGET, 256, 32'h0);
    for (int beat = 0; beat < 16; beat++) begin
      axi_write_t expected;
      expected.addr = CR_TARGET + 32'(16 * beat);
      expected.strb = 16'hFFFF;
      for (int word = 0; word < 4; word++) begin
        expected.data[32*word+:32] = 32'hA800_0000 + 32'(4 * beat + word);
        model.ext_write32(expected.addr + 32'(4 * word), expected.data[32*word+:32]);
      end
      model.axi_writes[8].push_back(expected);
    end
    hold_selftest(0);
    repair_boot(CFG_SELFTEST | CFG_REBIND, 32'd40000, 32'h0, CR_CHAIN);
    repair_wait_done(ok);
    release_selftest();
    if (!ok) return;
    reg_read(xfer_reg(0, `PG_XFER_STATUS), value);
    check(value == 32'h2, $sformatf("XFER_0 STATUS 0x%02h after an abort of the idle controller, expected DONE alone",
                                    value));
    reg_read(`PG_REG_IRQ_PENDING, value);
    check(value[`PG_IRQ_SRC_XFER_DONE] && !value[`PG_IRQ_SRC_XFER_ERROR],
          $sformatf("IRQ_PENDING 0x%08h, expected the done event of the host's chain alone", value));
    repair_check_release();
    repair_compare();
  endtask

  // CR-1: the master's read of the spare's data image is accepted and its data held back 20,000
  // cycles with WATCHDOG_LIMIT 3,000. Waiting for read data is not progress, so the master must
  // lose its role within WATCHDOG_LIMIT of its last beat, long before the data returns. The loss
  // shows as COORD.PHASE back at 2, because the next election waits for the abort and so for the data
  task automatic test_cr_watchdog_read_wait();
    bit ok;
    bit [31:0] coord;
    longint unsigned start;
    longint unsigned revoked;
    int limit;
    limit = 3000;
    watchdog_limit = 1_500_000;
    if (NUM_CORES < 4) begin
      fail("the case needs a failed core, two candidates and a spare");
      return;
    end
    repair_setup();
    abort_tasks(0, 16, 128);
    abort_clear_monitor();
    u_mem.set_backpressure(60);
    u_mem.set_latency(1, 8);
    u_mem.set_error_line_once(PROG_AREA + PROG_STRIDE + 32'h20, RESP_SLVERR_CODE);
    u_mem.set_slow_line_once(DATA_AREA + DATA_STRIDE + 32'h140, 20000);
    model.repair_load_failures[1] = 1;
    model.repair_master_stalls[0] = 1'b1;
    repair_boot(CFG_REBIND, 32'h0, 32'(limit));
    check(model.plan_elections == 2 && model.plan_task_host[1] == NUM_CORES - 1,
          $sformatf("model: %s, expected a second election and task 1 on the spare", model.plan_summary()));

    start = pg_tb_pkg::cycle;
    while (u_mem.slow_accepted == 0 && pg_tb_pkg::cycle - start < 300000) @(posedge clk);
    check(u_mem.slow_accepted != 0 && u_mem.slow_id == 5'd8,
          $sformatf("the master's read of the slow line was not seen (id %0d)", u_mem.slow_id));
    if (u_mem.slow_accepted == 0) return;

    // the last read beat of the master before the slow read bounds its last progress
    revoked = 0;
    coord = '0;
    while (u_mem.slow_answered == 0 && pg_tb_pkg::cycle - u_mem.slow_accepted < 30000) begin
      reg_read(`PG_REG_COORD, coord);
      if (coord[6:4] == 3'd2) begin
        revoked = pg_tb_pkg::cycle;
        break;
      end
    end
    begin
      longint unsigned last_beat;
      last_beat = (abort_read_beats[0].size() > 0) ? abort_read_beats[0][$] : 0;
      note($sformatf("slow read accepted at cycle %0d, last read beat of the master at %0d, role lost at %0d",
                     u_mem.slow_accepted, last_beat, revoked));
      check(revoked != 0 && u_mem.slow_answered == 0,
            $sformatf("COORD 0x%04h: the master waited for its read data without losing its role", coord));
      if (revoked != 0)
        check(revoked <= u_mem.slow_accepted + limit + 2000,
              $sformatf("master revoked %0d cycles after its read was accepted, WATCHDOG_LIMIT is %0d",
                        revoked - u_mem.slow_accepted, limit));
    end
    repair_wait_done(ok);
    if (!ok) return;
    abort_check_xfer(0, 32'h0, "master revoked while waiting for read data");
    repair_check_release();
    repair_compare();
  endtask

  // MFSR of CYCLE in a bundle that a split delays twice or more. Only the last unit, a
  // load-store unit, keeps a healthy ALU, and it loads in the bundle's first issue cycle, so the
  // multi-cycle rule blocks every delayed MFSR in the second. Each later cycle then issues one
  // MFSR. Every MFSR returns the count before the first issue cycle, which the cycle-count rule
  // gives
  task automatic test_cr_mfsr_double_split();
    for (int mode = 0; mode < 2; mode++) begin
      bit ok;
      bit [31:0] reroutes;
      bit [31:0] fallback;
      bit [31:0] cycles;
      int router_waits[int];
      int later[int];
      bit apart[int];
      bit [31:0] bases[int];
      int first_issue[$];
      int holds;
      int expected;
      int case_index;
      int slots[$];
      slot_t ops[$];
      int mfsr_regs[$];
      int last;
      string name;
      name = "MFSR of CYCLE behind a load on the only healthy ALU";
      last = NUM_UNITS - 1;
      mfsr_regs.delete();
      fault_case_begin(mode);
      for (int unit = 0; unit < last; unit++)
        if (views[0].ops[unit][OPS_ALU]) fault_case_set.add_operator(unit, OPS_ALU, 32'hFFFF_FFFF, 32'h0000_5A5A);
      fault_case_setup();
      slots = '{last};
      ops = '{enc_ldw(22, FAULT_REG_DATA, 0)};
      for (int unit = 0; unit < last && unit < 2; unit++) begin
        slots.push_back(unit);
        ops.push_back(enc_mfsr(20 + unit, SR_CYCLE));
        mfsr_regs.push_back(20 + unit);
      end
      case_index = fault_case_bundle(slots, ops);
      fault_case_run(name, ok, reroutes, fallback);
      if (!ok) continue;

      later[case_index] = 1 + mfsr_regs.size();
      bases[FAULT_REG_DATA] = DATA_DST;
      fault_case_expect(name, ok, reroutes, fallback, 0, later[case_index]);
      expected = rule_cycles(fault_case_prog, bases, router_waits, later, apart, first_issue, holds);
      reg_read(core_reg(0, `PG_CORE_CYCLES), cycles);
      check(cycles == 32'(expected), $sformatf("%s, %s: CYCLES %0d, the cycle-count rule gives %0d", name,
                                               mode ? "delay only" : "reroute and split", cycles, expected));
      foreach (mfsr_regs[entry]) begin
        int rd;
        rd = mfsr_regs[entry];
        if (observed_regs[0][rd].size() != 1) begin
          fail($sformatf("%s: r%0d written %0d times, once expected", name, rd, observed_regs[0][rd].size()));
          continue;
        end
        check(observed_regs[0][rd][0] == 32'(first_issue[case_index] - 1),
              $sformatf("%s, %s: r%0d = %0d after %0d later issue cycles, the count before the first issue cycle is %0d",
                        name, mode ? "delay only" : "reroute and split", rd, observed_regs[0][rd][0],
                        later[case_index], first_issue[case_index] - 1));
      end
    end
  endtask
