  // MAC-class operations on the load-store units of the default mix. lsu_mac_bundle runs
  // MAC-heavy random programs with no fault, in which many bundles hold a MAC-class operation on
  // one load-store unit beside a memory operation on the other. lsu_mac_fault runs the same kind
  // of programs with the MAC of a load-store unit faulty on every core, in the setting that the
  // seed selects: the router alone in reroute-and-split mode (seed 1 modulo 4) or delay-only (2),
  // and engine repair with the router in reroute-and-split (3) or delay-only mode (0).

  localparam int LSU_MAC_ROUTER_SPLIT = 1;
  localparam int LSU_MAC_ROUTER_DELAY = 2;
  localparam int LSU_MAC_ENGINE_SPLIT = 3;
  localparam int LSU_MAC_ENGINE_DELAY = 0;

  int lsu_mac_pairs[NUM_CORES];

  // +LSU_MAC_LOAD_FOLLOW=P follows P% of the loads with a MUL or ACCRD on their unit, for sweeps
  task automatic lsu_mac_programs(pg_rng rng, int unsigned salt);
    int load_follow;
    if (!$value$plusargs("LSU_MAC_LOAD_FOLLOW=%d", load_follow)) load_follow = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_mac_program generator;
      generator = new(views[core], test_seed * 1000 + salt + core, 40 + rng.below(20));
      generator.load_follow_percent = load_follow;
      generator.register_pool = rng.percent(60) ? NUM_UNITS + rng.below(8) : 0;
      generator.narrow_memory = rng.percent(40);
      images[core].take(generator.generate_mac_program(core));
      fill_data(images[core], DATA_BYTES / 4, test_seed * 61 + salt + core);
      images[core].req[3] = 1'b1;
      lsu_mac_pairs[core] = generator.lsu_mac_mem_bundles;
      note($sformatf("core %0d: %0d bundles, %0d branches, %0d loops, %0d with MAC and memory on the load-store units, %0d GPR writes right after a load on one unit, register pool %0d",
                     core, images[core].bundles.size(), generator.branches_placed, generator.loops_placed,
                     generator.lsu_mac_mem_bundles, generator.load_then_write_bundles, generator.register_pool));
    end
  endtask

  // a host-started boot, with REPAIR_CFG.REBIND set for engine repair after the maps are written
  task automatic lsu_mac_boot(int method, bit engine, output bit ok);
    bit [7:0] mask;
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    configure_repair();
    reg_write(`PG_REG_REPAIR_CFG, engine ? CFG_REBIND : 32'h0);
    if (method == BOOT_FETCH) begin
      reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
      reg_write(`PG_REG_CTRL, 32'h2);
      model.boot_from_table(TABLE_ADDR);
    end else begin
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
    end
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    mask = expected_tasks_ended();
    check(mask != 0, "model ended no task");
    wait_tasks_ended(mask, ok);
  endtask

  task automatic test_lsu_mac_bundle();
    bit ok;
    pg_rng rng;
    int pairs;
    rng = new(test_seed * 4111 + 3);
    lsu_mac_programs(rng, 300);
    pairs = 0;
    for (int core = 0; core < NUM_CORES; core++) pairs += lsu_mac_pairs[core];
    check(pairs > 0, "no bundle with a MAC-class and a memory operation on the load-store units");
    u_mem.set_backpressure(30 + rng.below(60));
    u_mem.set_latency(1, 2 + rng.below(12));
    u_host.max_delay = rng.below(3);
    boot_and_run(rng.below(3), ok);
    if (ok) compare_all();
  endtask

  // bundles that hold an operation that cannot stay on its own unit under the core's map
  function automatic bit lsu_mac_needs_repair(int core, bundle_t bundle);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      slot_t op;
      op = bundle_get(bundle, unit);
      if (f_class(op) == CLASS_NOP || f_class(op) == CLASS_CTRL) continue;
      if (!model.static_capable(core, unit, op)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // every bundle that needed repair, read back through the host window: a marked bundle is
  // unchanged, an unmarked one holds the same operations with each on a unit that can run it
  task automatic lsu_mac_check_rewrite(int core);
    bit [31:0] base;
    int checked;
    int wrong;
    base = `PG_ADDR_PTCM_BASE + (32'(core) << `PG_WINDOW_SHIFT);
    checked = 0;
    wrong = 0;
    foreach (images[core].bundles[index]) begin
      bundle_t original;
      bundle_t rewritten;
      bit [31:0] word;
      bit [31:0] mark;
      bit [1:0] resp;
      slot_t original_ops[$];
      slot_t rewritten_ops[$];
      original = images[core].bundles[index];
      if (!lsu_mac_needs_repair(core, original)) continue;
      checked++;
      rewritten = '0;
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        window_read(base + 32'(32 * index + 4 * slot), word, resp);
        check(resp == RESP_OKAY_CODE, $sformatf("core %0d bundle %0d slot %0d read answered %0d", core, index, slot,
                                                resp));
        rewritten = bundle_set(rewritten, slot, word);
      end
      window_read(base + `PG_MARK_OFFSET + 32'(4 * index), mark, resp);
      if (mark[0]) begin
        if (rewritten != original) begin
          if (wrong < 4)
            fail($sformatf("core %0d bundle %0d is marked and changed: %s, was %s", core, index,
                           disasm_bundle(rewritten, NUM_UNITS), disasm_bundle(original, NUM_UNITS)));
          wrong++;
        end
        continue;
      end
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        slot_t op;
        op = bundle_get(rewritten, slot);
        if (f_class(bundle_get(original, slot)) != CLASS_NOP) original_ops.push_back(bundle_get(original, slot));
        if (f_class(op) == CLASS_NOP) continue;
        rewritten_ops.push_back(op);
        if (f_class(op) != CLASS_CTRL && !model.static_capable(core, slot, op)) begin
          if (wrong < 4)
            fail($sformatf("core %0d bundle %0d unmarked with %s on unit %0d, which cannot run it: %s", core, index,
                           disasm(op), slot, disasm_bundle(rewritten, NUM_UNITS)));
          wrong++;
        end
      end
      original_ops.sort();
      rewritten_ops.sort();
      if (original_ops != rewritten_ops) begin
        if (wrong < 4)
          fail($sformatf("core %0d bundle %0d is not a permutation of its input: %s, was %s", core, index,
                         disasm_bundle(rewritten, NUM_UNITS), disasm_bundle(original, NUM_UNITS)));
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("core %0d: %0d of %0d rewritten bundles wrong", core, wrong, checked));
    note($sformatf("core %0d: %0d bundles needed repair and were read back", core, checked));
  endtask

  task automatic test_lsu_mac_fault();
    bit ok;
    pg_rng rng;
    int setting;
    bit engine;
    bit delay_only;
    int low;
    int method;
    int extra_faults;
    bit any_unit;

    // +LSU_MAC_EXTRA=N gives every faulty core N more random faults, for sweeps
    if (!$value$plusargs("LSU_MAC_EXTRA=%d", extra_faults)) extra_faults = -1;
    any_unit = $test$plusargs("LSU_MAC_ANY_UNIT");
    setting = test_seed % 4;
    engine = (setting == LSU_MAC_ENGINE_SPLIT || setting == LSU_MAC_ENGINE_DELAY);
    delay_only = (setting == LSU_MAC_ROUTER_DELAY || setting == LSU_MAC_ENGINE_DELAY);
    low = NUM_UNITS - 2;
    rng = new(test_seed * 6007 + 11);
    note($sformatf("%s, router %s", engine ? "engine repair" : "router alone",
                   delay_only ? "delay only" : "reroute and split"));
    lsu_mac_programs(rng, 700);
    fault_sets_empty(delay_only);
    for (int core = 0; core < NUM_CORES; core++) begin
      int unit;
      bit [39:0] mask;
      bit [39:0] value;

      // a core without a MAC on a load-store unit keeps an empty map; +LSU_MAC_ANY_UNIT takes any
      // unit with a MAC twin instead, for sweeps
      unit = low + ((core + test_seed) % 2);
      if (!views[core].ops[unit][OPS_MAC]) unit = low + ((core + test_seed + 1) % 2);
      if (any_unit) unit = views[core].nth_unit_with(CLASS_MAC, rng.below(views[core].units_with(CLASS_MAC)));
      if (!views[core].ops[unit][OPS_MAC]) continue;
      pg_fault_set::random_stuck(rng, 40, mask, value);
      fault_sets[core].add_operator(unit, OPS_MAC, mask, value, 1 + rng.below(3));
      if (!fault_sets[core].repairable(images[core].req)) begin
        fault_sets[core] = new(views[core]);
        continue;
      end
      if (extra_faults >= 0) fault_sets[core].add_random(rng, extra_faults, images[core].req);
      else if (rng.percent(30)) fault_sets[core].add_random(rng, 1, images[core].req);
    end
    u_mem.set_backpressure(30 + rng.below(60));
    u_mem.set_latency(1, 2 + rng.below(10));
    u_host.max_delay = rng.below(3);
    method = rng.percent(50) ? BOOT_FETCH : BOOT_REGISTERS;
    lsu_mac_boot(method, engine, ok);
    if (!ok) return;
    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
    if (!engine) begin
      check_router_counters();
      return;
    end

    // behind the engine the router may still spend cycles on marked bundles and at block entries
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] reroutes;
      bit [31:0] fallback;
      bit [31:0] unmarked;
      bit [31:0] marked;
      read_router_counters(core, reroutes, fallback);
      reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
      reg_read(repair_reg(core, `PG_REP_ENGINE_MARKED), marked);
      if (fault_sets[core].empty()) begin
        check(reroutes == 0 && fallback == 0 && unmarked == 0 && marked == 0,
              $sformatf("core %0d with an empty map: REROUTES %0d, FALLBACK_CYCLES %0d, FALLBACK_UNMARKED %0d, ENGINE_MARKED %0d",
                        core, reroutes, fallback, unmarked, marked));
        continue;
      end
      check(unmarked <= fallback, $sformatf("core %0d: FALLBACK_UNMARKED %0d above FALLBACK_CYCLES %0d", core,
                                            unmarked, fallback));
      if (delay_only) check(reroutes == 0, $sformatf("core %0d in delay-only mode: REROUTES %0d", core, reroutes));
      note($sformatf("core %0d: REROUTES %0d, FALLBACK_CYCLES %0d, FALLBACK_UNMARKED %0d, ENGINE_MARKED %0d", core,
                     reroutes, fallback, unmarked, marked));
      lsu_mac_check_rewrite(core);
    end
  endtask

  // the whole boot repair: self-test finds the MAC fault of a load-store unit on every core, and
  // each core rebinds its own MAC-heavy image; odd seeds leave the router in reroute-and-split
  // mode, even seeds set delay-only before boot
  task automatic test_lsu_mac_boot_repair();
    bit ok;
    pg_rng rng;
    bit delay_only;
    delay_only = (test_seed % 2) == 0;
    rng = new(test_seed * 7121 + 29);
    repair_setup();
    lsu_mac_programs(rng, 900);
    for (int core = 0; core < NUM_CORES; core++) begin
      int unit;
      unit = NUM_UNITS - 2 + ((core + test_seed) % 2);
      if (!views[core].ops[unit][OPS_MAC]) unit = NUM_UNITS - 2 + ((core + test_seed + 1) % 2);
      if (views[core].ops[unit][OPS_MAC] && views[core].units_with(CLASS_MAC) > 1) plant_operator(core, unit, OPS_MAC);
    end
    u_mem.set_backpressure(50 + rng.below(50));
    u_mem.set_latency(1, 2 + rng.below(8));
    note($sformatf("self-test and engine repair, router %s", delay_only ? "delay only" : "reroute and split"));
    repair_boot(CFG_SELFTEST | CFG_REBIND, 0, 0, 0, delay_only);
    repair_wait_done(ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) check_diagnosis(core);
    repair_check_release();
    repair_compare();
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] reroutes;
      bit [31:0] fallback;
      bit [31:0] unmarked;
      bit [31:0] marked;
      if (model.plan_task_host[core] != core) continue;
      read_router_counters(core, reroutes, fallback);
      reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
      reg_read(repair_reg(core, `PG_REP_ENGINE_MARKED), marked);
      check(unmarked <= fallback, $sformatf("core %0d: FALLBACK_UNMARKED %0d above FALLBACK_CYCLES %0d", core,
                                            unmarked, fallback));
      if (delay_only || expect_fmap_op[core] == 0)
        check(reroutes == 0, $sformatf("core %0d: REROUTES %0d", core, reroutes));
      note($sformatf("core %0d: REROUTES %0d, FALLBACK_CYCLES %0d, FALLBACK_UNMARKED %0d, ENGINE_MARKED %0d", core,
                     reroutes, fallback, unmarked, marked));
      if (expect_fmap_op[core] == 0) continue;
      model.set_fault_map(core, expect_fmap_op[core], expect_fmap_mux[core]);
      lsu_mac_check_rewrite(core);
    end
  endtask
