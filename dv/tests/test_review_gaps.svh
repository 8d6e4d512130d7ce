  // KR-3: a bank-conflict hold that meets a split bundle between its issue cycles. Bundle A
  // holds two loads of one bank, and bundle B, some empty bundles later, splits because the ALU
  // of unit 1 is faulty and no unit is idle. The gap is swept so that the hold falls before B,
  // on its first issue cycle, between its issue cycles and after it. The delayed add reads a
  // result of A that is still in flight at B's first read and a register that B itself rewrites,
  // and the bundle after B reads the delayed result on the forwarding paths.
  int kr3_hold_in_split = 0;

  task automatic kr3_count_holds();
`ifndef PG_TB_PORTS_ONLY
    forever begin
      @(posedge clk);
      if (dut.g_core[0].u_core.u_frontend.hold === 1'b1 && dut.g_core[0].u_core.u_frontend.id_split === 1'b1)
        kr3_hold_in_split++;
    end
`endif
  endtask

  task automatic test_kr3_split_hold();
    int seen[2];
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] cycles;
    bit [31:0] hold;
    int low;
    int high;
    if (NUM_UNITS < 4) begin
      fail("kr3_split_hold needs two units besides the load-store units");
      return;
    end
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    seen = '{0, 0};
    fork
      kr3_count_holds();
    join_none
    for (int gap = 0; gap <= 3; gap++) begin
      for (int mode = 0; mode < 2; mode++) begin
        string name;
        int split;
        int router_waits[int];
        int later[int];
        bit apart[int];
        bit [31:0] bases[int];
        int first_issue[$];
        int holds;
        int expected;
        int holds_before;
        name = $sformatf("KR-3 bank hold, split bundle %0d behind the loads", gap + 1);
        fault_case_begin(mode);
        fault_case_set.add_operator(1, OPS_ALU, 32'hFFFF_FFFF, 32'h0000_0000);
        fault_case_setup();

        // A: two loads of bank 0 and an add whose result the delayed operation reads
        void'(fault_case_bundle('{0, low, high}, '{enc_addi(24, 16, 3), enc_ldw(21, FAULT_REG_DATA, 0), enc_ldw(
                                22, FAULT_REG_DATA, 16)}));
        fault_case_prog.nops(gap);

        // B: the add on unit 1 is delayed, and unit 0 rewrites r11 in the first issue cycle
        split = fault_case_bundle('{1, 0}, '{enc_add(20, 24, 11), enc_addi(11, 14, 7)});
        fault_case_fill(split);

        // readers of the delayed result at distances 1 and 2, and of the loads
        void'(fault_case_bundle('{0}, '{enc_sub(23, 20, 12)}));
        void'(fault_case_bundle('{2}, '{enc_xor_(25, 20, 11)}));
        fault_case_prog.nops(1);
        void'(fault_case_bundle('{0, 2}, '{enc_add(26, 21, 22), enc_add(27, 20, 21)}));
        fault_case_prog.nops(2);
        void'(fault_case_bundle('{low}, '{enc_stw(20, FAULT_REG_STORE, 0)}));
        holds_before = kr3_hold_in_split;
        fault_case_run(name, ok, reroutes, fallback);
        note($sformatf("%s, %s: %0d hold cycles inside the split", name, mode ? "delay only" : "reroute and split",
                       kr3_hold_in_split - holds_before));
        seen[mode] += kr3_hold_in_split - holds_before;
        if (!ok) continue;

        // no idle unit in B, so one later issue cycle in either mode and no reroute
        fault_case_expect(name, ok, reroutes, fallback, 0, 1);
        later[split] = 1;
        bases[FAULT_REG_DATA] = DATA_DST;
        bases[FAULT_REG_STORE] = STORE_AREA;
        expected = rule_cycles(fault_case_prog, bases, router_waits, later, apart, first_issue, holds);
        reg_read(core_reg(0, `PG_CORE_CYCLES), cycles);
        check(cycles == 32'(expected), $sformatf("%s, %s: CYCLES %0d, the cycle-count rule gives %0d", name,
                                                 mode ? "delay only" : "reroute and split", cycles, expected));
        reg_read(core_reg(0, `PG_CORE_HOLD_BANK), hold);
        check(hold == 32'(holds), $sformatf("%s, %s: HOLD_BANK %0d, the bank rule gives %0d", name,
                                            mode ? "delay only" : "reroute and split", hold, holds));
      end
    end
`ifndef PG_TB_PORTS_ONLY
    check(seen[0] > 0 && seen[1] > 0, $sformatf("no sweep step held the pipeline inside a split (%0d and %0d hold cycles)",
                                                seen[0], seen[1]));
`endif
  endtask

  // DR-7 at six units: one healthy MAC unit and four MACs in one bundle, so the bundle issues in
  // four cycles. A load and an ALU add of the same bundle write registers that the delayed MACs
  // read. The load's result reaches the forwarding paths in exactly the fourth issue cycle, and
  // the delayed MACs must still take the values of the bundle's original read.
  task automatic test_dr7_fourth_issue();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] cycles;
    int macs[$];
    int low;
    int high;
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    for (int mode = 0; mode < 2; mode++) begin
      int index;
      int slots[$];
      slot_t ops[$];
      int router_waits[int];
      int later[int];
      bit apart[int];
      bit [31:0] bases[int];
      int first_issue[$];
      int holds;
      int expected;
      string name;
      name = "DR-7 four issue cycles with a load of the same bundle";
      fault_case_begin(mode);
      mac_units(macs);
      if (macs.size() < 4 || macs[3] >= low) begin
        fail("dr7_fourth_issue needs four MAC units below the load-store units on core 0");
        return;
      end
      for (int entry = 1; entry < macs.size(); entry++)
        fault_case_set.add_operator(macs[entry], OPS_MAC, 40'h00_FFFF_0000, 40'h00_0000_0000);
      fault_case_setup();
      for (int acc = 0; acc < 4; acc++) void'(fault_case_bundle('{macs[0]}, '{enc_accwr(acc, 10 + acc)}));
      fault_case_prog.nops(3);

      // the MAC of the first unit issues at once, the other three one per later cycle
      slots = '{macs[0], macs[1], macs[2], macs[3], low, high};
      ops = '{enc_mac(0, 10, 11, 0), enc_mac(1, 17, 12, 0), enc_msu(2, 13, 17, 1), enc_mac(3, 16, 15, 2),
              enc_ldw(16, FAULT_REG_DATA, 4), enc_addi(17, 18, 5)};
      index = fault_case_bundle(slots, ops);
      fault_case_fill(index);
      fault_case_prog.nops(3);
      for (int acc = 0; acc < 4; acc++) void'(fault_case_bundle('{macs[0]}, '{enc_accrd(20 + acc, acc, 0, 0, 0)}));
      void'(fault_case_bundle('{0}, '{enc_add(24, 16, 17)}));
      fault_case_run(name, ok, reroutes, fallback);
      if (!ok) continue;

      // every other MAC unit is faulty and no unit is idle: three later cycles in either mode
      fault_case_expect(name, ok, reroutes, fallback, 0, 3);
      later[index] = 3;
      bases[FAULT_REG_DATA] = DATA_DST;
      expected = rule_cycles(fault_case_prog, bases, router_waits, later, apart, first_issue, holds);
      reg_read(core_reg(0, `PG_CORE_CYCLES), cycles);
      check(cycles == 32'(expected), $sformatf("%s, %s: CYCLES %0d, the cycle-count rule gives %0d", name,
                                               mode ? "delay only" : "reroute and split", cycles, expected));
    end
  endtask

  // R2-6: the only core whose guard passes lacks a class that its own task needs, so it must
  // be elected although its self-repair failed. Core 0 loses every multiplier and runs the
  // only task with a multiply, and every other guard declines. The master repairs the declined
  // cores, then swaps its own task with one that needs no multiplier.
  task automatic test_r2_6_failed_master();
    bit ok;
    if (NUM_CORES < 2) begin
      fail("r2_6_failed_master needs a swap partner for core 0");
      return;
    end
    repair_setup();
    repair_tasks(NUM_CORES, 8'b0000_0001);
    for (int entry = 0; entry < views[0].units_with(CLASS_MAC); entry++)
      plant_operator(0, views[0].nth_unit_with(CLASS_MAC, entry), `PG_OPERATOR_MAC);
    for (int core = 1; core < NUM_CORES; core++) begin
      engine_force(core, 0);
      model.repair_kat_fail[core] = 1'b1;
    end
    repair_boot(CFG_SELFTEST | CFG_REBIND);
    check(model.plan_master == 0 && model.plan_moved[0],
          $sformatf("model: %s, expected core 0 as master and task 0 moved", model.plan_summary()));
    repair_wait_done(ok);
    engine_release_all();
    if (!ok) return;
    check_diagnosis(0);
    repair_check_release();
    repair_compare();
  endtask

  // DR-6 through the rebinding engine at the top level. The store data of one load-store unit
  // comes over a faulty result path from unit 1, and the other load-store unit stores another
  // value to the same word in the same bundle. Exchanging the two stores would fix the path and
  // leave memory with the wrong value, so the engine must mark the bundle and the router must
  // wait for the write-back path. Core 0 has the fault on the lower store, core 1 on the upper.
  function automatic pg_program dr6_store_pair_program(int core, int faulty_store);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int low;
    int high;
    int index;
    prog = new(views[core]);
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    prog.init_state();
    regs = '{1, 10, 11, 12};
    values = '{STORE_AREA, 32'h0000_1234 + core, 32'h0000_4321, 32'h0000_0ABC + core};
    prog.load_constants(regs, values);
    prog.nops(4);

    // r21 from unit 1, stored in the next bundle by the store behind the faulty path
    index = prog.new_bundle();
    prog.put(index, 1, enc_add(21, 10, 11));
    index = prog.new_bundle();
    prog.put(index, low, enc_stw(faulty_store == low ? 21 : 12, 1, 0));
    prog.put(index, high, enc_stw(faulty_store == high ? 21 : 12, 1, 0));
    prog.nops(4);
    void'(prog.add1(enc_ldw(26, 1, 0)));
    prog.nops(3);
    void'(prog.add1(enc_stw(26, 1, 4)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_dr6_engine_store_pair();
    bit ok;
    int cores;
    if (NUM_UNITS < 4) begin
      fail("dr6_engine_store_pair needs a producer unit besides the load-store units");
      return;
    end
    cores = (NUM_CORES >= 2) ? 2 : 1;
    repair_setup();
    images.delete();
    for (int core = 0; core < cores; core++) begin
      pg_task_image image;
      int faulty_store;
      faulty_store = (core == 0) ? NUM_UNITS - 2 : NUM_UNITS - 1;
      image = new(core);
      image.take(dr6_store_pair_program(core, faulty_store));
      fill_data(image, 16, 32'h6600 + core);
      image.req[3] = 1'b1;
      images.push_back(image);
      plant_path(core, faulty_store, `PG_OPERAND_B, 1, `PG_PATH_RESULT);
    end
    repair_boot(CFG_REBIND);
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    repair_compare();

    // one forwarding wait on each core, spent on the bundle that the engine marked
    for (int core = 0; core < cores; core++) begin
      bit [31:0] reroutes;
      bit [31:0] fallback;
      bit [31:0] unmarked;
      read_router_counters(core, reroutes, fallback);
      reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
      check(reroutes == 0 && fallback == 1 && unmarked == 0,
            $sformatf("core %0d: REROUTES %0d, FALLBACK_CYCLES %0d, FALLBACK_UNMARKED %0d, expected 0, 1 and 0", core,
                      reroutes, fallback, unmarked));
    end
  endtask

  // DR-9: a remap entry names the new host only once the move is complete. The host polls
  // REMAP and TASK_STATE of the moved task through the whole boot. Each entry is read before
  // the progress, which only grows once the entry is written, so a read of the new host with
  // progress short of the step's end is a write that came too early. Round 0 loses the first
  // master on an AXI error in the data image of the moved task, round 1 on the watchdog while
  // its engine is held in the rebinding of that task. The host writes the fault maps, so no
  // self-test runs.
  int dr9_window_polls;
  int dr9_polls;

  function automatic int dr9_needed_progress(int task_index);
    int host;
    bit [31:0] paths;
    host = model.plan_task_host[task_index];
    paths = '0;
    for (int consumer = 0; consumer < NUM_UNITS; consumer++) paths |= expect_fmap_path[host][consumer];
    return (expect_fmap_op[host] == 0 && expect_fmap_mux[host] == 0 && paths == 0) ? 2 : 3;
  endfunction

  task automatic dr9_watch(string name, int moved, int needed, bit stall_master, output bit ok);
    bit [31:0] status;
    bit [31:0] coord;
    bit [31:0] remap;
    bit [31:0] state;
    bit stalled;
    int early;
    longint unsigned start;
    dr9_window_polls = 0;
    dr9_polls = 0;
    early = 0;
    stalled = 0;
    ok = 0;
    start = pg_tb_pkg::cycle;
    while (pg_tb_pkg::cycle - start < 600000) begin
      reg_read(`PG_REG_COORD, coord);
      if (stall_master && !stalled && coord[6:4] == 3'd3) begin
        check(coord[3] && coord[2:0] == 3'd0, $sformatf("%s: COORD 0x%04h, expected core 0 elected", name, coord));
        engine_force(0, 1);
        stalled = 1;
      end
      reg_read(`PG_REG_REMAP_BASE + 4 * moved, remap);
      reg_read(`PG_REG_TASK_STATE + 4 * moved, state);
      dr9_polls++;
      if (state[2:0] >= 3'd1 && state[2:0] < 3'(needed)) begin
        dr9_window_polls++;
        if (remap[2:0] != 3'(moved) && early < 4) begin
          fail($sformatf("%s: REMAP_%0d names core %0d while TASK_STATE_%0d is 0x%02h, the move ends at progress %0d (COORD 0x%04h)",
                         name, moved, remap[2:0], moved, state, needed, coord));
          early++;
        end
      end else if (remap[2:0] != 3'(moved) && state[2:0] < 3'(needed) && early < 4) begin
        fail($sformatf("%s: REMAP_%0d names core %0d while TASK_STATE_%0d is 0x%02h (COORD 0x%04h)", name, moved,
                       remap[2:0], moved, state, coord));
        early++;
      end
      reg_read(`PG_REG_STATUS, status);
      if ((status & 32'h6) != 0) begin
        ok = 1;
        break;
      end
    end
    check(ok, $sformatf("%s: boot did not end within 600,000 cycles, STATUS 0x%08h", name, status));
    note($sformatf("%s: %0d polls, %0d of them while task %0d was between its program load and progress %0d", name,
                   dr9_polls, dr9_window_polls, moved, needed));
    check(dr9_window_polls > 0, $sformatf("%s: no poll fell inside the move of task %0d, so its order was not seen",
                                         name, moved));
  endtask

  task automatic test_dr9_remap_order();
    if (NUM_CORES < 3) begin
      fail("dr9_remap_order needs a spare core and two candidates");
      return;
    end
    for (int round = 0; round < 2; round++) begin
      bit ok;
      int needed;
      string name;
      name = (round == 0) ? "DR-9 master lost on an AXI error" : "DR-9 master lost with its engine held";
      repair_setup();
      repair_tasks(NUM_CORES - 1, 8'h00);

      // a data image of 2 KB, so that the loads of the moved task last
      foreach (images[task_index]) fill_data(images[task_index], 512, 32'h6900 + task_index);
      one_fault_each();
      u_mem.set_error_line_once(PROG_AREA + PROG_STRIDE + 32'h20, RESP_SLVERR_CODE);
      u_mem.set_backpressure(60);
      u_mem.set_latency(1, 8);
      skip_ext_line.delete();
      if (round == 0) begin
        u_mem.set_error_line_once(DATA_AREA + DATA_STRIDE + 32'h600, RESP_SLVERR_CODE);
        model.repair_load_failures[1] = 2;
        repair_boot(CFG_REBIND);
      end else begin
        model.repair_load_failures[1] = 1;
        model.repair_master_stalls[0] = 1'b1;
        repair_boot(CFG_REBIND, 32'h0, 32'd3000);
      end
      check(model.plan_elections == 2 && model.plan_moved[1] && model.plan_task_host[1] == NUM_CORES - 1,
            $sformatf("model: %s, expected a second election and task 1 on the spare", model.plan_summary()));
      needed = dr9_needed_progress(1);
      check(round == 0 || needed == 3, $sformatf("%s: the spare's map is empty, so nothing is rebound", name));
      dr9_watch(name, 1, needed, round == 1, ok);
      if (ok) repair_wait_done(ok);
      engine_release_all();
      if (!ok) continue;
      repair_check_release();
      repair_compare();
    end
  endtask
