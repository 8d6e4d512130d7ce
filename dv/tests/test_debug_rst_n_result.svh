  // rst_n alone at every clk cycle around the hand-over of a MEM_READ result to the TCK side.
  // A reset that finds the command running ends it with ERROR, and one that comes after the
  // result is posted leaves OK and the word, so the outcome may depend on the cycle at which
  // the reset starts but never on how long it lasts. The bound checkers watch the words
  // themselves.
  localparam bit [31:0] DBG_RESULT_ADDR = SCRATCH_AREA + 32'h300;
  localparam bit [31:0] DBG_RESULT_WORD = 32'hCAFE_F00D;
  localparam int DBG_RESULT_LATENCY = 8;
  localparam int DBG_RESULT_MAX_WIDTH = 40;
  localparam int DBG_RESULT_EARLY = 4;

  // clk cycles from the read's address handshake to its response, both at the pins
  int dbg_result_turnaround;

  // One MEM_READ with rst_n asserted for a number of cycles, starting a number of cycles after
  // the read's response at the pins (before it when negative). A delay of 0 asserts rst_n at
  // the edge that takes the response, so the first edge that sees it is the next one.
  task automatic dbg_reset_around_result(int delay, int width, output dbg_capture_t outcome, output bit ok);
    dbg_capture_t captured;
    bit reset_done;
    bit read_seen;
    bit outcome_seen;
    int polls;
    longint unsigned target;
    ok = 0;
    reset_done = 0;
    read_seen = 0;
    dbg_read_taken_cycle = 0;
    dbg_read_answered_cycle = 0;

    fork
      begin
        int waited;
        waited = 0;
        while (dbg_read_taken_cycle == 0 && waited < 20000) begin
          @(negedge clk);
          waited++;
        end
        if (dbg_read_taken_cycle != 0) begin
          read_seen = 1;
          target = dbg_read_taken_cycle + longint'(dbg_result_turnaround + delay);
          do @(posedge clk); while (pg_tb_pkg::cycle < target);
          rst_n <= 1'b0;
          repeat (width) @(posedge clk);
          rst_n <= 1'b1;
          release_cycle = pg_tb_pkg::cycle + 1;
          window_base = 32'h0;
          clear_observed();
          u_mem.clear_log();
          model.debug_reset();
        end
        reset_done = 1;
      end
    join_none

    dbg_scan(`PG_DBG_OP_MEM_READ, DBG_RESULT_ADDR, 32'h0, captured);
    check(captured.status != `PG_DBG_BUSY, $sformatf("delay %0d width %0d: MEM_READ not taken", delay, width));

    // every capture that is not BUSY belongs to this command and must agree with the first
    outcome_seen = 0;
    polls = 0;
    do begin
      dbg_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
      polls++;
      if (captured.status != `PG_DBG_BUSY) begin
        if (!outcome_seen) outcome = captured;
        else
          check(captured.status == outcome.status && captured.op == outcome.op && captured.result == outcome.result,
                $sformatf({"delay %0d width %0d: capture STATUS %0d OP %0d RESULT 0x%08h after STATUS %0d OP %0d ",
                           "RESULT 0x%08h for the same command"}, delay, width, captured.status, captured.op,
                          captured.result, outcome.status, outcome.op, outcome.result));
        outcome_seen = 1;
      end
    end while ((!reset_done || captured.status == `PG_DBG_BUSY) && polls < DBG_POLLS);
    wait fork;

    check(read_seen, $sformatf("delay %0d width %0d: the debug read did not reach the AXI4 manager", delay, width));
    check(reset_done && outcome_seen && captured.status != `PG_DBG_BUSY,
          $sformatf("delay %0d width %0d: captures still BUSY after %0d scans", delay, width, polls));
    if (!read_seen || !outcome_seen) return;
    if (delay >= 0)
      check(dbg_read_answered_cycle == dbg_read_taken_cycle + longint'(dbg_result_turnaround),
            $sformatf("delay %0d width %0d: response %0d cycles after the address, %0d in the run without reset",
                      delay, width, dbg_read_answered_cycle - dbg_read_taken_cycle, dbg_result_turnaround));

    // OK with the word or ERROR with zero, both for this MEM_READ
    ok = outcome.op == `PG_DBG_OP_MEM_READ &&
        ((outcome.status == `PG_DBG_OK && outcome.result == DBG_RESULT_WORD) ||
         (outcome.status == `PG_DBG_ERROR && outcome.result == '0));
    check(ok, $sformatf({"delay %0d width %0d: MEM_READ ended with STATUS %0d OP %0d RESULT 0x%08h, ",
                         "expected OK with 0x%08h or ERROR with zero"}, delay, width, outcome.status, outcome.op,
                        outcome.result, DBG_RESULT_WORD));
  endtask

  // Resets from a few cycles before the response to three TCK periods and more after it,
  // which spans the acknowledge's two synchronizer registers and the capture edge. Each delay
  // runs at the shortest and the longest width and one between that moves with the delay.
  task automatic dbg_result_sweep(int latency, int step, int tck_cycles, inout int trials, inout int mismatches);
    bit ok;
    int last_delay;
    int first_ok_delay;
    int last_error_delay;
    dbg_capture_t captured;

    // the response's place, from a read without reset
    u_mem.set_latency(latency, latency);
    dbg_read_taken_cycle = 0;
    dbg_read_answered_cycle = 0;
    dbg_mem_read(DBG_RESULT_ADDR, $sformatf("MEM_READ without reset, latency %0d", latency));
    check(dbg_last.result == DBG_RESULT_WORD, $sformatf("MEM_READ without reset gave 0x%08h", dbg_last.result));
    require(dbg_read_taken_cycle != 0 && dbg_read_answered_cycle > dbg_read_taken_cycle,
            "test setup: the debug read was not seen at the pins");
    dbg_result_turnaround = int'(dbg_read_answered_cycle - dbg_read_taken_cycle);
    if (dbg_result_turnaround <= DBG_RESULT_EARLY) begin
      fail($sformatf("test setup: response %0d cycles after the address", dbg_result_turnaround));
      return;
    end

    last_delay = 3 * tck_cycles + 8;
    first_ok_delay = last_delay + 1;
    last_error_delay = -DBG_RESULT_EARLY - 1;
    for (int delay = -DBG_RESULT_EARLY; delay <= last_delay; delay += step) begin
      int widths[3];
      bit [1:0] status_at_delay;
      bit status_known;
      bit mismatch;
      int width_known;
      widths = '{1, DBG_RESULT_MAX_WIDTH, 2 + (delay + DBG_RESULT_EARLY) * 13 % (DBG_RESULT_MAX_WIDTH - 2)};
      status_known = 0;
      mismatch = 0;
      foreach (widths[index]) begin
        dbg_reset_around_result(delay, widths[index], captured, ok);
        trials++;
        if (!ok) continue;
        if (!status_known) begin
          status_at_delay = captured.status;
          width_known = widths[index];
          status_known = 1;
        end else if (captured.status != status_at_delay) begin
          mismatch = 1;
          fail($sformatf("latency %0d delay %0d: rst_n for %0d cycles left STATUS %0d, for %0d cycles STATUS %0d",
                         latency, delay, width_known, status_at_delay, widths[index], captured.status));
        end
        if (captured.status == `PG_DBG_OK && delay < first_ok_delay) first_ok_delay = delay;
        if (captured.status == `PG_DBG_ERROR && delay > last_error_delay) last_error_delay = delay;
      end
      if (mismatch) mismatches++;
    end
    note($sformatf("latency %0d, response %0d cycles after the address: ERROR up to delay %0d, OK from delay %0d",
                   latency, dbg_result_turnaround, last_error_delay, first_ok_delay));

    // ERROR before the result, OK after it, and nothing else in between
    check(last_error_delay >= -DBG_RESULT_EARLY, $sformatf("latency %0d: no reset ended the MEM_READ with ERROR",
                                                          latency));
    check(first_ok_delay <= last_delay, $sformatf("latency %0d: no MEM_READ ended with OK under a reset", latency));
    check(last_error_delay < first_ok_delay,
          $sformatf("latency %0d: ERROR after a reset at delay %0d, though one at delay %0d already left OK", latency,
                    last_error_delay, first_ok_delay));
  endtask

  task automatic test_debug_rst_n_result();
    bit ok;
    bit [31:0] expected;
    bit known;
    int tck_cycles;
    int trials;
    int mismatches;
    watchdog_limit = 8_000_000;

    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    dbg_open(ok);
    if (!ok) return;
    // a slow TCK, 40 clk cycles, unless the run fixes another
    if (u_jtag.fixed_half == 0ns) u_jtag.tck_half = 50ns;
    tck_cycles = int'(2 * u_jtag.half() / 2.5ns);

    ext_write32(DBG_RESULT_ADDR, DBG_RESULT_WORD);
    require(model.debug_mem_read(DBG_RESULT_ADDR, expected, known) == RESP_OKAY && known &&
                expected == DBG_RESULT_WORD, "test setup: the model does not read the word back");
    u_mem.set_backpressure(100);

    // every delay at one phase of the response against TCK, every fourth delay at the
    // phase half a TCK period later
    trials = 0;
    mismatches = 0;
    dbg_result_sweep(DBG_RESULT_LATENCY, 1, tck_cycles, trials, mismatches);
    dbg_result_sweep(DBG_RESULT_LATENCY + tck_cycles / 2, 4, tck_cycles, trials, mismatches);
    note($sformatf("%0d resets, %0d delays whose outcome depended on the width", trials, mismatches));

    // the debug module works on after the last reset
    u_mem.set_latency(2, 2);
    dbg_mem_read(DBG_RESULT_ADDR, "MEM_READ after the resets");
  endtask
