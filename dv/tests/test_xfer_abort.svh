  // Transfer abort during boot: a core stopped at the barrier while its transfer waits on read
  // data, a master revoked by the watchdog in the middle of a load into the spare's data TCM,
  // and a barrier that falls into a write burst into the data TCM. Each case is run once to the
  // end and compared with the model, and once more with rst_n asserted while the abort is under
  // way, followed by a host access in the first cycle after release and a clean boot.

  localparam int ABORT_LONG_BUNDLES = 200;
  localparam int ABORT_BURST_WORDS = 2048;
  localparam int ABORT_BURST_INDEX = 10;
  localparam int WATCHDOG_WAIT = 6000;

  // read beats taken by each repair port, with their cycles
  longint unsigned abort_read_beats[8][$];
  longint unsigned abort_first_ar[8];
  int abort_later_ars[8];

  always @(posedge clk) begin
    if (rst_n === 1'b1 && axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid >= 5'd8 && axi_rid < 5'd16)
      abort_read_beats[axi_rid-8].push_back(pg_tb_pkg::cycle);
    if (rst_n === 1'b1 && axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid >= 5'd8 && axi_arid < 5'd16 &&
        abort_first_ar[axi_arid-8] == 0 && u_mem.slow_accepted != 0 && pg_tb_pkg::cycle > u_mem.slow_accepted)
      abort_first_ar[axi_arid-8] = pg_tb_pkg::cycle;
    if (rst_n === 1'b1 && axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_arid >= 5'd8 && axi_arid < 5'd16 &&
        u_mem.slow_accepted != 0 && pg_tb_pkg::cycle > u_mem.slow_accepted)
      abort_later_ars[axi_arid-8]++;
  end

  function automatic void abort_clear_monitor();
    for (int port = 0; port < 8; port++) begin
      abort_read_beats[port].delete();
      abort_first_ar[port] = 0;
      abort_later_ars[port] = 0;
    end
  endfunction

  // every bundle of the long task writes a distinct value, so a bundle that was never loaded
  // differs from its image
  function automatic pg_program build_abort_long(int task_index, int bundles, int first_value);
    pg_program prog;
    prog = new(views[task_index]);
    prog.load_constant(3, SCRATCH_AREA + SCRATCH_STRIDE * task_index);
    while (prog.size() < bundles - 4) prog.put(prog.size(), 0, enc_movi(1, first_value + prog.size()));
    void'(prog.add1(enc_stw(1, 3, 0)));
    prog.finish();
    return prog;
  endfunction

  // task 0 is the long one, the others are short, and the last core is the spare
  function automatic void abort_tasks(int long_bundles, int long_words, int task1_words, int first_value = 'h1000);
    images.delete();
    for (int task_index = 0; task_index < NUM_CORES - 1; task_index++) begin
      pg_task_image image;
      image = new(task_index);
      if (task_index == 0 && long_bundles > 0) image.take(build_abort_long(0, long_bundles, first_value));
      else image.take(build_repair_task(task_index, task_index, 1'b0));
      fill_data(image, task_index == 0 ? long_words : (task_index == 1 ? task1_words : 16), 32'h6100 + task_index);
      image.req[3] = 1'b1;
      images.push_back(image);
    end
  endfunction

  task automatic abort_wait_phase(int phase, string what, output bit ok);
    bit [31:0] coord;
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    coord = '0;
    while (int'(coord[6:4]) < phase && pg_tb_pkg::cycle - start < 400000) begin
      reg_read(`PG_REG_COORD, coord);
      repeat (4) @(posedge clk);
    end
    ok = int'(coord[6:4]) >= phase;
    check(ok, $sformatf("%s: COORD 0x%04h, PHASE %0d not reached", what, coord, phase));
  endtask

  // STATUS shows ABORTED alone and ERR_ADDR keeps its last value; no other controller is aborted
  task automatic abort_check_xfer(int aborted_core, bit [31:0] err_addr, string what);
    bit [31:0] value;
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(xfer_reg(core, `PG_XFER_STATUS), value);
      if (core == aborted_core) begin
        check(value[3:0] == 4'b1000, $sformatf("%s: XFER_%0d STATUS 0x%02h, expected ABORTED with BUSY, DONE and ERROR clear",
                                               what, core, value));
        reg_read(xfer_reg(core, `PG_XFER_ERR_ADDR), value);
        check(value == err_addr, $sformatf("%s: XFER_%0d ERR_ADDR 0x%08h after the abort, expected 0x%08h", what, core,
                                           value, err_addr));
      end else begin
        check(!value[`PG_XFER_STATUS_ABORTED], $sformatf("%s: XFER_%0d STATUS 0x%02h, aborted without cause", what, core,
                                                         value));
      end
    end
  endtask

  // the bundles of one burst of a program TCM through the host window
  task automatic abort_read_bundles(int core, int first, int count, output logic [31:0] words[$]);
    words.delete();
    for (int bundle = first; bundle < first + count; bundle++)
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        bit [31:0] value;
        bit [1:0] resp;
        window_read(`PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT) + 32'(32 * bundle + 4 * slot), value, resp);
        check(resp == RESP_OKAY_CODE, $sformatf("program TCM read of core %0d bundle %0d answered %0d", core, bundle,
                                                resp));
        words.push_back(value);
      end
  endtask

  // data TCM words from the image's destination by backdoor
  function automatic void abort_dtcm_words(int core, int offset, int count, output logic [31:0] words[$]);
    words.delete();
    for (int index = 0; index < count; index++) begin
      logic [38:0] word;
      word = backdoor_get(core, ((offset + 4 * index) >> 2) & 3, ((offset + 4 * index) >> 4) & 'hFFF);
      words.push_back(word[31:0]);
    end
  endfunction

  // a load cut by the abort leaves whole beats of the image and zero behind them
  function automatic int abort_prefix(int core, pg_task_image image, string what);
    logic [31:0] words[$];
    int written;
    abort_dtcm_words(core, image.data_dst, image.data.size(), words);
    written = 0;
    while (written < words.size() && words[written] === image.data[written]) written++;
    for (int index = written; index < words.size(); index++)
      if (words[index] !== 32'h0) begin
        fail($sformatf("%s: core %0d data TCM 0x%04h holds 0x%08h behind the %0d loaded words", what, core,
                       image.data_dst + 4 * index, words[index], written));
        return written;
      end
    check(written % 4 == 0, $sformatf("%s: core %0d holds %0d words of its data image, not whole beats", what, core,
                                      written));
    return written;
  endfunction

  // main reset in the middle of an abort, a host read in the first cycle after release, and the
  // registers the abort had changed back at their reset values
  task automatic abort_reset_now(string what);
    int delay;
    bit [31:0] value;
    note($sformatf("main reset %s", what));
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    delay = u_host.max_delay;
    u_host.max_delay = 0;
    fork
      begin
        bit [31:0] status;
        bit [1:0] resp;
        u_host.read32(xfer_reg(0, `PG_XFER_STATUS), status, resp);
        check(resp == RESP_OKAY_CODE && status == 32'h0,
              $sformatf("XFER_0 STATUS read in the first cycle after reset: 0x%08h, answer %0d", status, resp));
      end
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    window_base = 32'h0;
    clear_observed();
    u_mem.clear_log();
    u_mem.clear_slow_lines();
    wait fork;
    u_host.max_delay = delay;
    reg_read(`PG_REG_COORD, value);
    check(value == 32'h0, $sformatf("COORD 0x%04h after reset %s", value, what));
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(xfer_reg(core, `PG_XFER_STATUS), value);
      check(value == 32'h0, $sformatf("XFER_%0d STATUS 0x%02h after reset %s", core, value, what));
    end
  endtask

  // the same tasks again without anything going wrong, compared with the model
  task automatic abort_clean_boot(int long_bundles, int long_words, int task1_words);
    bit ok;
    repair_setup();
    abort_tasks(long_bundles, long_words, task1_words);
    repair_boot(CFG_REBIND);
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    repair_compare();
  endtask

  // core 0's last program burst waits for its data far past BARRIER_LIMIT under heavy
  // backpressure. The barrier stops core 0, the global phase waits for the read to come back,
  // and its data lands nowhere. Task 0 moves to the spare core
  task automatic test_xfer_abort_barrier();
    bit [31:0] slow_line;
    int last_burst;
    watchdog_limit = 1_500_000;
    if (NUM_CORES < 3) begin
      fail("the case needs a stopped core, a master and a spare");
      return;
    end
    last_burst = (ABORT_LONG_BUNDLES - 1) / 8 * 8;
    slow_line = PROG_AREA + 32'(32 * last_burst + 16);
    for (int round = 0; round < 2; round++) begin
      bit ok;
      logic [31:0] at_global[$];
      logic [31:0] at_end[$];
      bit [31:0] barrier_end;
      bundle_t earlier[$];

      // a first boot leaves core 0's program TCM with other values, which rst_n keeps
      earlier.delete();
      if (round == 0) begin
        repair_setup();
        abort_tasks(ABORT_LONG_BUNDLES, 16, 16, 'h2000);
        for (int bundle = last_burst; bundle < images[0].bundles.size(); bundle++)
          earlier.push_back(images[0].bundles[bundle]);
        repair_boot(CFG_REBIND);
        repair_wait_done(ok);
        if (!ok) return;
      end

      repair_setup();
      abort_tasks(ABORT_LONG_BUNDLES, 16, 16);
      abort_clear_monitor();
      u_mem.set_backpressure(25);
      u_mem.set_latency(2, 12);
      u_mem.set_slow_line_once(slow_line, 40000);
      model.repair_barrier_stop[0] = 1'b1;
      repair_boot(CFG_REBIND, 32'd20000);
      barrier_end = 32'(repair_boot_start) + 32'd20000;
      check(model.plan_task_host[0] == NUM_CORES - 1 && model.plan_master == 1,
            $sformatf("model: %s, expected task 0 on the spare and core 1 master", model.plan_summary()));

      if (round == 1) begin
        abort_wait_phase(2, "barrier", ok);
        if (!ok) return;
        check(u_mem.slow_accepted != 0 && u_mem.slow_answered == 0, "the slow read is not pending at the barrier");
        repeat (2000) @(posedge clk);
        abort_reset_now("while core 0's aborted transfer waits for its read data");
        abort_clean_boot(ABORT_LONG_BUNDLES, 16, 16);
        continue;
      end

      // while the read is owed the controller drains with BUSY and the coordinator waits in
      // PHASE 2
      abort_wait_phase(2, "barrier", ok);
      if (!ok) return;
      repeat (1000) @(posedge clk);
      begin
        bit [31:0] status;
        bit [31:0] coord;
        reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
        reg_read(`PG_REG_COORD, coord);
        if (u_mem.slow_answered == 0) begin
          check(status[3:0] == 4'b0001, $sformatf("XFER_0 STATUS 0x%02h while the aborted read is owed, expected BUSY alone",
                                                  status));
          check(coord[6:4] == 3'd2, $sformatf("COORD 0x%04h while the aborted read is owed, expected PHASE 2", coord));
        end else begin
          fail("the slow read was answered before the drain could be observed");
        end
      end

      // the read was accepted before the barrier and answered after it
      abort_wait_phase(3, "global phase after the abort", ok);
      if (!ok) return;
      check(u_mem.slow_accepted != 0 && u_mem.slow_accepted < barrier_end,
            $sformatf("slow read of core 0 accepted at cycle %0d, barrier ends near %0d", u_mem.slow_accepted,
                      barrier_end));
      check(u_mem.slow_answered != 0,
            $sformatf("global phase started at cycle %0d before the aborted read was answered", pg_tb_pkg::cycle));
      abort_read_bundles(0, last_burst, images[0].bundles.size() - last_burst, at_global);
      repair_wait_done(ok);
      if (!ok) return;

      // the dropped data may only arrive after release, so the bundles are read again after it
      while (u_mem.slow_answered == 0 && pg_tb_pkg::cycle - u_mem.slow_accepted < 100000) @(posedge clk);
      repeat (200) @(posedge clk);
      abort_read_bundles(0, last_burst, images[0].bundles.size() - last_burst, at_end);
      foreach (at_end[index]) begin
        int bundle;
        bit [31:0] image_word;
        bundle = last_burst + index / NUM_UNITS;
        image_word = images[0].bundles[bundle][32*(index%NUM_UNITS)+:32];
        check(at_end[index] === at_global[index],
              $sformatf("core 0 bundle %0d slot %0d changed after the abort completed: 0x%08h, then 0x%08h", bundle,
                        index % NUM_UNITS, at_global[index], at_end[index]));
        check(at_end[index] === earlier[index/NUM_UNITS][32*(index%NUM_UNITS)+:32],
              $sformatf("core 0 bundle %0d slot %0d holds 0x%08h (image 0x%08h), expected 0x%08h of the boot before, because the read was dropped",
                        bundle, index % NUM_UNITS, at_end[index], image_word, earlier[index/NUM_UNITS][32*(index%NUM_UNITS)+:32]));
      end
      abort_check_xfer(0, 32'h0, "core stopped at the barrier");
      repair_check_release();
      repair_compare();
    end
  endtask

  // task 1's local load fails, so master core 0 loads it into the spare. Its read of the second
  // data burst waits far past WATCHDOG_LIMIT, the watchdog revokes it, and core 2 redoes the
  // step once the abort has taken the owed read
  task automatic test_xfer_abort_master();
    bit [31:0] load_error;
    bit [31:0] slow_line;
    int spare;
    watchdog_limit = 1_500_000;
    if (NUM_CORES < 4) begin
      fail("the case needs a failed core, two candidates and a spare");
      return;
    end
    spare = NUM_CORES - 1;
    load_error = PROG_AREA + PROG_STRIDE + 32'h20;
    slow_line = DATA_AREA + DATA_STRIDE + 32'h140;
    for (int round = 0; round < 2; round++) begin
      bit ok;
      logic [31:0] before_reload[$];
      repair_setup();
      abort_tasks(0, 16, 128);
      abort_clear_monitor();
      u_mem.set_backpressure(60);
      u_mem.set_latency(1, 8);
      u_mem.set_error_line_once(load_error, RESP_SLVERR_CODE);
      u_mem.set_slow_line_once(slow_line, 20000);
      model.repair_load_failures[1] = 1;
      model.repair_master_stalls[0] = 1'b1;
      repair_boot(CFG_REBIND, 32'h0, 32'd3000);
      check(model.plan_elections == 2 && model.plan_task_host[1] == spare,
            $sformatf("model: %s, expected a second election and task 1 on the spare", model.plan_summary()));

      // the revoked master's read is pending until long after the watchdog
      begin
        longint unsigned start;
        start = pg_tb_pkg::cycle;
        while (u_mem.slow_accepted == 0 && pg_tb_pkg::cycle - start < 300000) @(posedge clk);
        check(u_mem.slow_accepted != 0 && u_mem.slow_id == 5'd8,
              $sformatf("the master's read of the slow line was not seen (id %0d)", u_mem.slow_id));
        if (u_mem.slow_accepted == 0) return;
      end
      begin
        bit [31:0] coord;
        repeat (WATCHDOG_WAIT) @(posedge clk);
        reg_read(`PG_REG_COORD, coord);
        note($sformatf("%0d cycles after the slow read: COORD 0x%04h, %0d later reads of the master", WATCHDOG_WAIT, coord,
                       abort_later_ars[0]));
      end
      if (round == 1) begin
        repeat (8000 - WATCHDOG_WAIT) @(posedge clk);
        check(u_mem.slow_answered == 0, "the slow read was answered before the reset");
        abort_reset_now("while the revoked master's transfer waits for its read data");
        abort_clean_boot(0, 16, 128);
        continue;
      end

      // the new master starts only after the owed read came back, and the dropped burst never
      // reached the spare's data TCM
      begin
        longint unsigned start;
        start = pg_tb_pkg::cycle;
        while (abort_first_ar[2] == 0 && pg_tb_pkg::cycle - start < 100000) @(posedge clk);
      end
      abort_dtcm_words(spare, DATA_DST + 'h100, 64, before_reload);
      check(abort_first_ar[2] != 0, "core 2 never issued a read after the revocation");
      if (abort_first_ar[2] != 0) begin
        check(u_mem.slow_answered != 0 && u_mem.slow_answered < abort_first_ar[2],
              $sformatf("new master's first read at cycle %0d, the revoked master's read answered at %0d",
                        abort_first_ar[2], u_mem.slow_answered));
        foreach (before_reload[index])
          check(before_reload[index] === 32'h0,
                $sformatf("spare data TCM 0x%04h holds 0x%08h before the new master reloads it",
                          DATA_DST + 'h100 + 4 * index, before_reload[index]));
      end
      repair_wait_done(ok);
      if (!ok) return;
      abort_check_xfer(0, 32'h0, "revoked master");
      begin
        bit [31:0] value;
        reg_read(xfer_reg(1, `PG_XFER_STATUS), value);
        check(value[2] && value[5:4] == RESP_SLVERR_CODE && !value[3],
              $sformatf("XFER_1 STATUS 0x%02h after the failed local load, expected ERROR with SLVERR", value));
        reg_read(xfer_reg(1, `PG_XFER_ERR_ADDR), value);
        check(value == load_error, $sformatf("XFER_1 ERR_ADDR 0x%08h, expected 0x%08h", value, load_error));
      end
      repair_check_release();
      repair_compare();
    end
  endtask

  // the barrier falls into core 0's data load at a sweep of points just after a burst's read
  // data arrived, so some of them cut its write burst into the data TCM. The ready signals are
  // always high and the latency fixed, so every boot runs the same up to its barrier
  task automatic test_xfer_abort_burst();
    bit ok;
    longint unsigned burst_done;
    int offsets[$];
    int first_beat;
    int cut_bursts;
    watchdog_limit = 3_000_000;
    if (NUM_CORES < 3) begin
      fail("the case needs a stopped core, a master and a spare");
      return;
    end
    u_host.max_delay = 0;
    offsets = '{0, 4, 8, 12, 16, 20, 24, 28};

    // timing of core 0's data load, from a boot that completes
    repair_setup();
    abort_tasks(24, ABORT_BURST_WORDS, 16);
    abort_clear_monitor();
    u_mem.set_latency(4, 4);
    repair_boot(CFG_REBIND, 32'h0002_0000);
    repair_wait_done(ok);
    if (!ok) return;
    first_beat = 2 * images[0].bundles.size();
    if (abort_read_beats[0].size() < first_beat + ABORT_BURST_WORDS / 4) begin
      fail($sformatf("core 0's repair port took %0d read beats, expected %0d", abort_read_beats[0].size(),
                     first_beat + ABORT_BURST_WORDS / 4));
      return;
    end
    burst_done = abort_read_beats[0][first_beat+16*ABORT_BURST_INDEX+15] - repair_boot_start;
    note($sformatf("data burst %0d of core 0 read by cycle %0d of boot", ABORT_BURST_INDEX, burst_done));
    repair_check_release();
    repair_compare();

    cut_bursts = 0;
    foreach (offsets[point]) begin
      int written;
      logic [31:0] at_global[$];
      logic [31:0] at_end[$];
      repair_setup();
      abort_tasks(24, ABORT_BURST_WORDS, 16);
      abort_clear_monitor();
      u_mem.set_latency(4, 4);
      model.repair_barrier_stop[0] = 1'b1;
      for (int offset = 0; offset < 4 * ABORT_BURST_WORDS; offset += 4) skip_dtcm_word[0][DATA_DST+offset] = 1'b1;
      repair_boot(CFG_REBIND, 32'(burst_done) + 32'(offsets[point]));
      abort_wait_phase(3, "global phase after the abort", ok);
      if (!ok) return;
      abort_dtcm_words(0, DATA_DST, ABORT_BURST_WORDS, at_global);
      repair_wait_done(ok);
      if (!ok) return;
      abort_dtcm_words(0, DATA_DST, ABORT_BURST_WORDS, at_end);
      foreach (at_end[index])
        if (at_end[index] !== at_global[index]) begin
          fail($sformatf("barrier at +%0d: core 0 data TCM 0x%04h changed after the abort completed: 0x%08h, then 0x%08h",
                         offsets[point], DATA_DST + 4 * index, at_global[index], at_end[index]));
          break;
        end
      written = abort_prefix(0, images[0], $sformatf("barrier at +%0d", offsets[point]));
      check(written / 4 <= abort_read_beats[0].size() - first_beat,
            $sformatf("barrier at +%0d: %0d beats in the data TCM, %0d read", offsets[point], written / 4,
                      abort_read_beats[0].size() - first_beat));
      note($sformatf("barrier at +%0d: %0d of %0d data words loaded, %0d beats into a burst", offsets[point], written,
                     ABORT_BURST_WORDS, written / 4 % 16));
      if (written / 4 % 16 != 0) cut_bursts++;
      abort_check_xfer(0, 32'h0, $sformatf("barrier at +%0d", offsets[point]));
      repair_check_release();
      repair_compare();
    end

    // a count of beats that is not a multiple of 16 shows a burst cut after its first beat, as
    // long as the controller writes whole 16-beat bursts from the image's 4 KB aligned start
    check(cut_bursts > 0, "no barrier point fell inside a write burst, the sweep needs moving");

    // main reset at the same point in the data load
    repair_setup();
    abort_tasks(24, ABORT_BURST_WORDS, 16);
    abort_clear_monitor();
    u_mem.set_latency(4, 4);
    repair_boot(CFG_REBIND, 32'(burst_done) + 32'd8);
    while (abort_read_beats[0].size() < first_beat + 16 * ABORT_BURST_INDEX + 16 &&
           pg_tb_pkg::cycle - repair_boot_start < 200000)
      @(posedge clk);
    repeat (6) @(posedge clk);
    abort_reset_now("in the middle of core 0's data load");
    abort_clean_boot(24, ABORT_BURST_WORDS, 16);
  endtask
