  localparam int MIX_ROUTER_SPLIT = 0;
  localparam int MIX_ROUTER_DELAY = 1;
  localparam int MIX_ENGINE_SPLIT = 2;
  localparam int MIX_ENGINE_DELAY = 3;

  // one core's case: program, fault set, the later issue cycles per bundle that the router
  // rules give (router alone in each mode, and behind the engine), the reroutes in
  // reroute-and-split mode, the case bundles, and the engine's rewritten bundles and marks
  typedef struct {
    string name;
    int reroutes;
    int case_bundles[$];
    int later_split[int];
    int later_delay[int];
    int later_engine[int];
    bundle_t rewritten[int];
    bit marked[int];
  } mix_expect_t;

  pg_program   mix_progs[NUM_CORES];
  pg_fault_set mix_sets[NUM_CORES];
  mix_expect_t mix_expects[NUM_CORES];
  int          mix_cores;

  function automatic string mix_scenario_name(int scenario);
    case (scenario)
      MIX_ROUTER_SPLIT: return "router alone, reroute and split";
      MIX_ROUTER_DELAY: return "router alone, delay only";
      MIX_ENGINE_SPLIT: return "engine repair, reroute and split";
      default: return "engine repair, delay only";
    endcase
  endfunction

  // lowest unit whose MAC and read-port muxes are healthy, for the set-up and read-out bundles
  function automatic int mix_healthy_mac(int core, pg_fault_set set);
    for (int unit = 0; unit < NUM_UNITS; unit++)
      if (views[core].ops[unit][OPS_MAC] && !set.operator_faulty(unit, OPS_MAC) && !set.mux_faulty(unit, 0) &&
          !set.mux_faulty(unit, 1))
        return unit;
    return -1;
  endfunction

  // the bundle after an engine move along a search path: the operation on path[i] goes to
  // path[i+1], and the last node's operation (a NOP, or the one that closes a rotation) to path[0]
  function automatic bundle_t mix_moved(bundle_t bundle, int path[$]);
    bundle_t result;
    result = bundle;
    for (int step = 0; step + 1 < path.size(); step++)
      result = bundle_set(result, path[step+1], bundle_get(bundle, path[step]));
    return bundle_set(result, path[0], bundle_get(bundle, path[path.size()-1]));
  endfunction

  // operands by MOVI, the four accumulators written from them on a healthy MAC, and empty
  // bundles so that no case bundle waits for its operands
  function automatic pg_program mix_begin(int core, pg_fault_set set);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int mac;
    int index;
    prog = new(views[core]);
    regs = '{FAULT_REG_STORE, FAULT_REG_DATA, FAULT_REG_ONE, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19};
    values = '{STORE_AREA, DATA_DST, 1, 32'h0000_1234 + core, 32'hFFFF_8765, 32'h0000_0321, 32'h0000_7F0F,
               32'hFFFF_FFFD, 32'h0000_00C8 + core, 32'h0000_4001, 32'hFFFF_9ABC, 32'h0000_0055, 32'h0000_0777};
    index = -1;
    foreach (regs[entry]) begin
      if (entry % NUM_UNITS == 0) index = prog.new_bundle();
      prog.put(index, entry % NUM_UNITS, enc_movi(regs[entry], int'(values[entry][15:0])));
    end
    prog.nops(3);
    mac = mix_healthy_mac(core, set);
    for (int acc = 0; acc < 4; acc++) prog.put(prog.new_bundle(), mac, enc_accwr(acc, 11 + acc));
    prog.nops(3);
    return prog;
  endfunction

  // every accumulator read out and the program ended
  function automatic void mix_end(int core, pg_program prog, pg_fault_set set);
    int mac;
    prog.nops(3);
    mac = mix_healthy_mac(core, set);
    for (int acc = 0; acc < 4; acc++) prog.put(prog.new_bundle(), mac, enc_accrd(28 + acc, acc, 0, 0, 1));
    prog.nops(4);
    prog.finish();
  endfunction

  // ALU adds on the units between the MAC units 0 to 3 and the load-store units (eight units)
  function automatic void mix_fill_middle(pg_program prog, int index);
    for (int unit = 4; unit < NUM_UNITS - 2; unit++) prog.put(index, unit, enc_add(NUM_REGS - 8 + unit, 12, 13));
  endfunction

  function automatic void mix_clear_expect(int core, string name);
    mix_expects[core].name = name;
    mix_expects[core].reroutes = 0;
    mix_expects[core].case_bundles.delete();
    mix_expects[core].later_split.delete();
    mix_expects[core].later_delay.delete();
    mix_expects[core].later_engine.delete();
    mix_expects[core].rewritten.delete();
    mix_expects[core].marked.delete();
  endfunction

  // the case bundles and their fallback marks after engine repair, against the original program
  // with the expected moves. The set-up bundles are not read back, because each host read takes
  // about ten cycles.
  task automatic mix_check_rewrite(int core, string scenario);
    bit [31:0] base;
    int wrong;
    base = `PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT);
    wrong = 0;

    foreach (mix_expects[core].case_bundles[entry]) begin
      int index;
      bundle_t expected;
      bit [31:0] word;
      bit [1:0] resp;

      index = mix_expects[core].case_bundles[entry];
      expected = mix_expects[core].rewritten.exists(index) ? mix_expects[core].rewritten[index] :
          mix_progs[core].bundles[index];
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        window_read(base + 32'(32 * index + 4 * slot), word, resp);
        if (resp != RESP_OKAY_CODE || word !== bundle_get(expected, slot)) begin
          if (wrong < 4)
            fail($sformatf("%s, %s: core %0d bundle %0d slot %0d reads 0x%08h (response %0d), expected %s",
                           mix_expects[core].name, scenario, core, index, slot, word, resp,
                           disasm(bundle_get(expected, slot))));
          wrong++;
        end
      end

      window_read(base + `PG_MARK_OFFSET + 32'(4 * index), word, resp);
      if (resp != RESP_OKAY_CODE || word !== 32'(mix_expects[core].marked.exists(index))) begin
        if (wrong < 4)
          fail($sformatf("%s, %s: core %0d bundle %0d mark word 0x%08h, expected %0d", mix_expects[core].name, scenario,
                         core, index, word, mix_expects[core].marked.exists(index)));
        wrong++;
      end
    end

    check(wrong == 0, $sformatf("%s, %s: core %0d, %0d program TCM words or marks differ from the expected rewrite",
                                mix_expects[core].name, scenario, core, wrong));
  endtask

  // one boot of every core's case, compared with the fault-free model, then the router
  // counters, CYCLES by the cycle-count rule and, after engine repair, the rewritten image
  task automatic mix_boot(int scenario, output bit ok);
    bit [7:0] mask;
    bit engine;
    bit delay_only;
    engine = (scenario == MIX_ENGINE_SPLIT || scenario == MIX_ENGINE_DELAY);
    delay_only = (scenario == MIX_ROUTER_DELAY || scenario == MIX_ENGINE_DELAY);

    // a new model for every boot; the programs and fault sets keep the views they were built on
    setup_environment();
    u_mem.clear_memory();
    for (int core = 0; core < mix_cores; core++) begin
      pg_task_image image;
      image = new(core);
      fill_data(image, 64, 32'h6D00 + 16 * scenario + core);
      image.take(mix_progs[core]);
      image.req[3] = 1'b1;
      images.push_back(image);
    end

    u_plant.clear();
    fault_sets_empty(delay_only);
    for (int core = 0; core < mix_cores; core++) fault_sets[core] = mix_sets[core];
    note($sformatf("boot with %s", mix_scenario_name(scenario)));

    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    configure_repair();
    reg_write(`PG_REG_REPAIR_CFG, engine ? CFG_REBIND : 32'h0);
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table(TABLE_ADDR);
    run_model();

    wait_boot_done(ok);
    if (!ok) return;
    mask = expected_tasks_ended();
    check(mask != 0, "model ended no task");
    wait_tasks_ended(mask, ok);
    if (!ok) return;

    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();

    for (int core = 0; core < mix_cores; core++) begin
      string name;
      int later[int];
      int router_waits[int];
      bit apart[int];
      bit [31:0] bases[int];
      int first_issue[$];
      int holds;
      int expected_cycles;
      int expected_fallback;
      int expected_reroutes;
      int expected_marked;
      bit [31:0] reroutes;
      bit [31:0] fallback;
      bit [31:0] unmarked;
      bit [31:0] marked;
      bit [31:0] cycles;
      name = $sformatf("%s, %s, core %0d", mix_expects[core].name, mix_scenario_name(scenario), core);
      case (scenario)
        MIX_ROUTER_SPLIT: later = mix_expects[core].later_split;
        MIX_ROUTER_DELAY: later = mix_expects[core].later_delay;
        default: later = mix_expects[core].later_engine;
      endcase
      expected_fallback = 0;
      foreach (later[index]) expected_fallback += later[index];
      expected_reroutes = (scenario == MIX_ROUTER_SPLIT) ? mix_expects[core].reroutes : 0;
      expected_marked = engine ? mix_expects[core].marked.size() : 0;

      read_router_counters(core, reroutes, fallback);
      reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
      reg_read(repair_reg(core, `PG_REP_ENGINE_MARKED), marked);
      check(reroutes == 32'(expected_reroutes) && fallback == 32'(expected_fallback),
            $sformatf("%s: REROUTES %0d, FALLBACK_CYCLES %0d, the router rules give %0d and %0d", name, reroutes,
                      fallback, expected_reroutes, expected_fallback));
      check(unmarked == (engine ? 32'h0 : fallback),
            $sformatf("%s: FALLBACK_UNMARKED %0d with FALLBACK_CYCLES %0d", name, unmarked, fallback));
      if (engine)
        check(marked == 32'(expected_marked), $sformatf("%s: ENGINE_MARKED %0d, expected %0d", name, marked,
                                                        expected_marked));

      bases[FAULT_REG_DATA] = DATA_DST;
      bases[FAULT_REG_STORE] = STORE_AREA;
      expected_cycles = rule_cycles(mix_progs[core], bases, router_waits, later, apart, first_issue, holds);
      reg_read(core_reg(core, `PG_CORE_CYCLES), cycles);
      check(cycles == 32'(expected_cycles), $sformatf("%s: CYCLES %0d, the cycle-count rule gives %0d", name, cycles,
                                                      expected_cycles));
      if (engine) mix_check_rewrite(core, mix_scenario_name(scenario));
    end
  endtask

  // every core runs a case of its own under its own single fault, so that one boot covers up to
  // four cases, and each test boots once per setting: the router alone in either mode, and engine
  // repair with the router in either mode
  task automatic mix_run_all(string test);
    longint unsigned start;
    for (int scenario = MIX_ROUTER_SPLIT; scenario <= MIX_ENGINE_DELAY; scenario++) begin
      bit ok;
      start = pg_tb_pkg::cycle;
      mix_boot(scenario, ok);
      note($sformatf("%s, %s: %0d cycles", test, mix_scenario_name(scenario), pg_tb_pkg::cycle - start));
    end
  endtask

  function automatic bit mix_build_fits(string test, int cores);
    if (NUM_UNITS < 6 || UNIT_OPS != '0) begin
      fail($sformatf("%s needs the default mix with MAC units 0 to 3 besides the load-store units", test));
      return 0;
    end
    if (NUM_CORES < cores) begin
      fail($sformatf("%s needs %0d cores", test, cores));
      return 0;
    end
    return 1;
  endfunction

  // KR-7: the FIR read-out bundle of accumulator 0, with the first accumulate of the next output
  // (MACZ) on unit 0, accumulates on units 1 to 3, the ACCRD on the lower load-store unit and a
  // NOP on the upper one. Each single MAC fault is taken once after a load on the upper
  // load-store unit in the bundle before, and the faults of the lower load-store unit and of unit
  // 1 once more with no load there. After that load the ACCRD cannot go to the upper unit, so the
  // search goes on from unit 0: the ACCRD to unit 0 and the MACZ to the upper unit.
  function automatic pg_program kr7_readout_program(int core, pg_fault_set set, bit with_load, output int readout);
    pg_program prog;
    int low;
    int high;
    int index;
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    prog = mix_begin(core, set);
    index = prog.new_bundle();
    if (with_load) prog.put(index, high, enc_ldw(20, FAULT_REG_DATA, 4 + 4 * core));
    readout = prog.new_bundle();
    prog.put(readout, 0, enc_macz(0, 14, 15, MFN_HI_A));
    prog.put(readout, 1, enc_mac(1, 16, 17, 0));
    prog.put(readout, 2, enc_mac(2, 10, 18, MFN_HI_B));
    prog.put(readout, 3, enc_msu(3, 19, 11, 0));
    mix_fill_middle(prog, readout);
    prog.put(readout, low, enc_accrd(21, 0, 0, 0, 1));
    prog.nops(3);
    prog.put(prog.new_bundle(), 0, enc_add(22, with_load ? 20 : FAULT_REG_ONE, 21));
    mix_end(core, prog, set);
    return prog;
  endfunction

  task automatic test_kr7_readout();
    int faults[$];
    bit loads[$];
    int low;
    int high;
    if (!mix_build_fits("kr7_readout", 1)) return;
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    faults = '{0, 1, 2, 3, low, high, low, 1};
    loads = '{1, 1, 1, 1, 1, 1, 0, 0};
    for (int first = 0; first < faults.size(); first += NUM_CORES) begin
      setup_environment();
      u_mem.clear_memory();
      mix_cores = (faults.size() - first < NUM_CORES) ? faults.size() - first : NUM_CORES;
      for (int core = 0; core < mix_cores; core++) begin
        int unit;
        bit with_load;
        int readout;
        unit = faults[first+core];
        with_load = loads[first+core];
        mix_sets[core] = new(views[core]);
        mix_sets[core].add_operator(unit, OPS_MAC);
        mix_progs[core] = kr7_readout_program(core, mix_sets[core], with_load, readout);
        mix_clear_expect(core, $sformatf("KR-7 read-out bundle, MAC of unit %0d faulty, %s", unit,
                                         with_load ? "after a load on the upper load-store unit" : "no load before"));
        mix_expects[core].case_bundles = '{readout - 1, readout};

        // the upper unit holds the NOP, so its fault touches nothing
        if (unit == high) continue;

        // delay-only delays the faulty unit's operation, and an ACCRD takes its MACZ with it
        mix_expects[core].later_delay[readout] = 1;

        // reroute to the only idle unit, except an ACCRD right after a load there
        if (unit == low && with_load) begin
          mix_expects[core].later_split[readout] = 1;
          mix_expects[core].rewritten[readout] = mix_moved(mix_progs[core].bundles[readout], '{low, 0, high});
        end else begin
          mix_expects[core].reroutes = 1;
          mix_expects[core].rewritten[readout] = mix_moved(mix_progs[core].bundles[readout], '{unit, high});
        end
      end
      mix_run_all("kr7_readout");
    end
  endtask

  // KR-7: an ACCRD on the upper load-store unit and a load on the same unit in the next bundle,
  // whose register writes share that unit's write port. Core 0 has no fault. On core 1 the MAC of
  // the lower load-store unit is faulty and its ACCRD moves to the upper unit, on core 2 the
  // operand-A mux of the lower unit is faulty and its load moves to the upper unit, and on core 3
  // the MAC of unit 0 is faulty and its accumulate moves to the lower unit beside the ACCRD.
  function automatic pg_program kr7_accrd_load_program(int core, pg_fault_set set, output int accrd_bundle,
                                                        output int load_bundle);
    pg_program prog;
    int low;
    int high;
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    prog = mix_begin(core, set);
    accrd_bundle = prog.new_bundle();
    prog.put(accrd_bundle, 0, enc_mac(0, 14, 15, MFN_HI_B));
    prog.put(accrd_bundle, 1, enc_add(24, 12, 13));
    prog.put(accrd_bundle, 2, enc_mac(2, 16, 17, 0));
    prog.put(accrd_bundle, 3, enc_msu(3, 18, 19, MFN_HI_A));
    mix_fill_middle(prog, accrd_bundle);
    prog.put(accrd_bundle, (core == 1) ? low : high, enc_accrd(21, 1, 0, 0, 1));
    load_bundle = prog.new_bundle();
    prog.put(load_bundle, (core == 2) ? low : high, enc_ldw(22, FAULT_REG_DATA, 8 + 4 * core));
    prog.nops(3);
    prog.put(prog.new_bundle(), 1, enc_add(23, 21, 22));
    mix_end(core, prog, set);
    return prog;
  endfunction

  task automatic test_kr7_accrd_load();
    int low;
    int high;
    if (!mix_build_fits("kr7_accrd_load", 4)) return;
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    setup_environment();
    u_mem.clear_memory();
    mix_cores = 4;
    for (int core = 0; core < mix_cores; core++) begin
      int accrd_bundle;
      int load_bundle;
      mix_sets[core] = new(views[core]);
      case (core)
        1: mix_sets[core].add_operator(low, OPS_MAC);
        2: mix_sets[core].add_mux(low, `PG_OPERAND_A);
        3: mix_sets[core].add_operator(0, OPS_MAC);
        default: ;
      endcase
      mix_progs[core] = kr7_accrd_load_program(core, mix_sets[core], accrd_bundle, load_bundle);
      case (core)
        1: mix_clear_expect(core, "KR-7 ACCRD moved to the upper load-store unit before its load");
        2: mix_clear_expect(core, "KR-7 load moved to the upper load-store unit after its ACCRD");
        3: mix_clear_expect(core, "KR-7 ACCRD and load on the upper load-store unit, an accumulate moved");
        default: mix_clear_expect(core, "KR-7 ACCRD and load on the upper load-store unit");
      endcase
      mix_expects[core].case_bundles = '{accrd_bundle, load_bundle};
      if (core == 0) continue;

      // one operation moves to the idle unit, or is delayed by one cycle
      mix_expects[core].reroutes = 1;
      mix_expects[core].later_delay[(core == 2) ? load_bundle : accrd_bundle] = 1;
      case (core)
        1: mix_expects[core].rewritten[accrd_bundle] = mix_moved(mix_progs[core].bundles[accrd_bundle], '{low, high});
        2: mix_expects[core].rewritten[load_bundle] = mix_moved(mix_progs[core].bundles[load_bundle], '{low, high});
        default: begin
          mix_expects[core].rewritten[accrd_bundle] = mix_moved(mix_progs[core].bundles[accrd_bundle], '{0, low});
        end
      endcase
    end
    mix_run_all("kr7_accrd_load");
  endtask

  // KR-6: two full bundles of four MACs and two memory operations under a fault of the MAC of
  // unit 0 to 3 (core k takes unit k). In the first the lower load-store unit stores to the word
  // that the upper one loads, so the load must return the old word. In the second both store to
  // one word, and the upper store must stay last. No permutation exists, so the engine marks
  // both bundles and leaves them alone, and the router issues the faulty unit's operation in a
  // second cycle while the memory operations keep their order.
  function automatic pg_program kr6_full_program(int core, pg_fault_set set, output int first, output int second);
    pg_program prog;
    int low;
    int high;
    int index;
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    prog = mix_begin(core, set);
    first = prog.new_bundle();
    prog.put(first, 0, enc_mac(0, 10, 11, 0));
    prog.put(first, 1, enc_mac(1, 12, 13, MFN_HI_A));
    prog.put(first, 2, enc_msu(2, 14, 15, MFN_HI_B));
    prog.put(first, 3, enc_mac(3, 16, 17, 0));
    mix_fill_middle(prog, first);
    prog.put(first, low, enc_stw(12, FAULT_REG_DATA, 8));
    prog.put(first, high, enc_ldw(20, FAULT_REG_DATA, 8));
    second = prog.new_bundle();
    prog.put(second, 0, enc_msu(0, 18, 19, MFN_HI_A));
    prog.put(second, 1, enc_mac(1, 10, 14, 0));
    prog.put(second, 2, enc_mac(2, 15, 16, 0));
    prog.put(second, 3, enc_macz(3, 17, 11, MFN_HI_B));
    mix_fill_middle(prog, second);
    prog.put(second, low, enc_stw(13, FAULT_REG_DATA, 12));
    prog.put(second, high, enc_stw(18, FAULT_REG_DATA, 12));

    // both words read back
    prog.nops(3);
    index = prog.new_bundle();
    prog.put(index, low, enc_ldw(21, FAULT_REG_DATA, 8));
    prog.put(index, high, enc_ldw(22, FAULT_REG_DATA, 12));
    mix_end(core, prog, set);
    return prog;
  endfunction

  task automatic test_kr6_full_bundle();
    if (!mix_build_fits("kr6_full_bundle", 1)) return;
    if (NUM_UNITS != 6) begin
      fail("kr6_full_bundle needs six units, where four MACs and two memory operations fill a bundle");
      return;
    end
    setup_environment();
    u_mem.clear_memory();
    mix_cores = (NUM_CORES < 4) ? NUM_CORES : 4;
    for (int core = 0; core < mix_cores; core++) begin
      int first;
      int second;
      mix_sets[core] = new(views[core]);
      mix_sets[core].add_operator(core, OPS_MAC);
      mix_progs[core] = kr6_full_program(core, mix_sets[core], first, second);
      mix_clear_expect(core, $sformatf("KR-6 full bundles, MAC of unit %0d faulty", core));
      mix_expects[core].case_bundles = '{first, second};

      // no idle unit and no rotation: one later issue cycle each, in every mode
      mix_expects[core].later_split[first] = 1;
      mix_expects[core].later_split[second] = 1;
      mix_expects[core].later_delay = mix_expects[core].later_split;
      mix_expects[core].later_engine = mix_expects[core].later_split;
      mix_expects[core].marked[first] = 1'b1;
      mix_expects[core].marked[second] = 1'b1;
    end
    mix_run_all("kr6_full_bundle");
  endtask
