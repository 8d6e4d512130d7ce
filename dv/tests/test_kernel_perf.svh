  typedef struct {
    int unit;
    int operator_index;
  } perf_case_t;

  localparam int PERF_LIMIT_PERCENT = 15;
  localparam bit [39:0] PERF_STUCK_BIT = 40'h10;
  localparam bit [31:0] PERF_DUP_ENABLE = 32'h1;

  int perf_file = 0;
  bit perf_dup_watch = 0;

  // every operation of the running image that the duplication checker predicts a duplicate of,
  // while kernel_perf runs: bit s of entry pc stands for slot s of bundle pc
  for (genvar core = 0; core < `PG_MAX_CORES; core++) begin : g_perf_dup
    if (core < NUM_CORES) begin : g_watch
      bit [7:0] slots[1 << `PG_PC_W];

      always @(posedge clk) begin
        if (perf_dup_watch && rst_n === 1'b1 && dut.g_core[core].u_core.u_dup_checker.first_reg === 1'b1)
          for (int unit = 0; unit < NUM_UNITS; unit++)
            if (dut.g_core[core].u_core.u_dup_checker.choice_valid[unit] === 1'b1)
              slots[dut.g_core[core].u_core.u_dup_checker.bundle_pc_reg]
                  [dut.g_core[core].u_core.u_dup_checker.choice_primary[3*unit+:3]] = 1'b1;
      end

      function automatic void clear();
        foreach (slots[pc]) slots[pc] = '0;
      endfunction

      function automatic int count(int first, int last);
        int found;
        found = 0;
        for (int pc = first; pc <= last; pc++) found += $countones(slots[pc]);
        return found;
      endfunction

      function automatic int unsigned pairs_expected();
        return dut.g_core[core].u_core.u_dup_checker.pairs_expected;
      endfunction
    end else begin : g_watch
      function automatic void clear();
      endfunction

      function automatic int count(int first, int last);
        return 0;
      endfunction

      function automatic int unsigned pairs_expected();
        return 0;
      endfunction
    end
  end

  function automatic void perf_dup_clear();
    g_perf_dup[0].g_watch.clear();
    g_perf_dup[1].g_watch.clear();
    g_perf_dup[2].g_watch.clear();
    g_perf_dup[3].g_watch.clear();
    g_perf_dup[4].g_watch.clear();
    g_perf_dup[5].g_watch.clear();
    g_perf_dup[6].g_watch.clear();
    g_perf_dup[7].g_watch.clear();
  endfunction

  function automatic int perf_dup_count(int core, int first, int last);
    case (core)
      0: return g_perf_dup[0].g_watch.count(first, last);
      1: return g_perf_dup[1].g_watch.count(first, last);
      2: return g_perf_dup[2].g_watch.count(first, last);
      3: return g_perf_dup[3].g_watch.count(first, last);
      4: return g_perf_dup[4].g_watch.count(first, last);
      5: return g_perf_dup[5].g_watch.count(first, last);
      6: return g_perf_dup[6].g_watch.count(first, last);
      default: return g_perf_dup[7].g_watch.count(first, last);
    endcase
  endfunction

  function automatic int unsigned perf_pairs_expected(int core);
    case (core)
      0: return g_perf_dup[0].g_watch.pairs_expected();
      1: return g_perf_dup[1].g_watch.pairs_expected();
      2: return g_perf_dup[2].g_watch.pairs_expected();
      3: return g_perf_dup[3].g_watch.pairs_expected();
      4: return g_perf_dup[4].g_watch.pairs_expected();
      5: return g_perf_dup[5].g_watch.pairs_expected();
      6: return g_perf_dup[6].g_watch.pairs_expected();
      default: return g_perf_dup[7].g_watch.pairs_expected();
    endcase
  endfunction

  typedef struct {
    int issued;
    int body;
    int body_duplicated;
    string why;
  } perf_ops_t;

  // ALU, SHIFT and MAC-class operations that the program issues from entry to HALT, walked from
  // the image with its loops as static_waits walks it, and those of the loop bodies. Engine repair
  // and split bundles move operations between slots and cycles, so the counts hold for every fault.
  function automatic perf_ops_t perf_ops(pg_kernel_case kernel, int core);
    perf_ops_t ops;
    int pc;
    int loop_start;
    int loop_end;
    int loop_count;
    int executed;
    bit halt;
    ops = '{0, 0, 0, ""};
    pc = 0;
    loop_start = -1;
    loop_end = -1;
    loop_count = 0;
    executed = 0;
    halt = 0;
    while (!halt) begin
      if (pc >= kernel.prog.size() || executed >= 100000) begin
        ops.why = $sformatf("the walk left the program at bundle %0d after %0d bundles", pc, executed);
        return ops;
      end
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        slot_t op;
        op = bundle_get(kernel.prog.bundles[pc], unit);
        case (f_class(op))
          CLASS_ALU, CLASS_SHIFT, CLASS_MAC: ops.issued++;
          CLASS_CTRL: begin
            if (f_op(op) == CTRL_HALT) halt = 1;
            else if (f_op(op) == CTRL_LOOP && f_loop_level(op) == 0) begin
              loop_start = pc + 3;
              loop_end = pc + f_loop_end(op);
              loop_count = f_loop_count(op);
            end else begin
              ops.why = $sformatf("bundle %0d holds a control operation that the walk does not follow", pc);
              return ops;
            end
          end
          default: ;
        endcase
      end
      executed++;
      if (pc == loop_end && loop_count > 1) begin
        loop_count--;
        pc = loop_start;
      end else begin
        if (pc == loop_end) loop_end = -1;
        pc++;
      end
    end
    foreach (kernel.builder.loops[index]) begin
      loop_report_t loop;
      loop = kernel.builder.loops[index];
      ops.body += loop.ops_per_class[CLASS_ALU] + loop.ops_per_class[CLASS_SHIFT] + loop.ops_per_class[CLASS_MAC];
      ops.body_duplicated += perf_dup_count(core, loop.body_start, loop.body_start + loop.body_bundles - 1);
    end
    return ops;
  endfunction

  function automatic string operator_name(int operator_index);
    case (operator_index)
      `PG_OPERATOR_ALU: return "ALU";
      `PG_OPERATOR_SHIFT: return "SHIFT";
      default: return "MAC";
    endcase
  endfunction

  // operators of core 0 whose class has another unit with that operator
  function automatic void perf_cases(ref perf_case_t cases[$]);
    cases.delete();
    for (int operator_index = 0; operator_index < 3; operator_index++) begin
      int units;
      units = 0;
      for (int unit = 0; unit < NUM_UNITS; unit++) units += int'(views[0].ops[unit][operator_index]);
      if (units < 2) continue;
      for (int unit = 0; unit < NUM_UNITS; unit++)
        if (views[0].ops[unit][operator_index]) cases.push_back('{unit, operator_index});
    end
  endfunction

  // one boot of the kernel on every core, the listed cores with their fault; returns 0 when
  // the cluster did not get through
  task automatic perf_boot(string kernel, bit delay_only, perf_case_t cases[$], int first, output bit ok,
                          input bit [31:0] dup_ctrl = 32'h0);
    bit [7:0] mask;
    setup_environment();
    kernel_images(kernel);
    fault_sets_empty(delay_only);
    for (int core = 0; core < NUM_CORES; core++)
      if (first + core < cases.size())
        fault_sets[core].add_operator(cases[first+core].unit, cases[first+core].operator_index, PERF_STUCK_BIT,
                                      PERF_STUCK_BIT);
    u_plant.clear();
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    configure_repair();
    reg_write(`PG_REG_REPAIR_CFG, delay_only ? 32'h0 : 32'h2);
    if (dup_ctrl != 0)
      for (int core = 0; core < NUM_CORES; core++) begin
        bit [31:0] value;
        reg_write(repair_reg(core, `PG_REP_DUP_CTRL), dup_ctrl);
        reg_read(repair_reg(core, `PG_REP_DUP_CTRL), value);
        check(value == dup_ctrl, $sformatf("core %0d DUP_CTRL reads 0x%08h, written 0x%08h", core, value, dup_ctrl));
      end
    perf_dup_clear();
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table(TABLE_ADDR);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    mask = expected_tasks_ended();
    wait_tasks_ended(mask, ok);
    if (!ok) return;
    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
    for (int core = 0; core < NUM_CORES; core++) kernel_check_outputs(core);
  endtask

  task automatic perf_row(string kernel, string mode, string fault, int core, bit [31:0] base_cycles, bit ok,
                          int expected_marked = -1);
    bit [31:0] cycles;
    bit [31:0] fallback;
    bit [31:0] unmarked;
    bit [31:0] reroutes;
    bit [31:0] marked;
    bit [31:0] pairs;
    bit [31:0] mismatches;
    bit [31:0] participants;
    perf_ops_t ops;
    real added;
    string verdict;
    string duplication;
    bit engine;
    if (!ok) begin
      $fdisplay(perf_file, "%s\t%s\t%s\t-\t%0d\t-\t-\t-\t-\t-\tnot run, boot or comparison failed\t-\t-\t-\t-\t-\t-\t-",
                kernel, mode, fault, base_cycles);
      return;
    end
    engine = (mode == "engine" || mode == "dup");
    reg_read(core_reg(core, `PG_CORE_CYCLES), cycles);
    reg_read(repair_reg(core, `PG_REP_FALLBACK), fallback);
    reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
    reg_read(repair_reg(core, `PG_REP_REROUTES), reroutes);
    reg_read(repair_reg(core, `PG_REP_ENGINE_MARKED), marked);
    added = (base_cycles == 0) ? 0.0 : 100.0 * (real'(cycles) - real'(base_cycles)) / real'(base_cycles);
    verdict = "reported";
    if (engine) begin
      verdict = (added <= real'(PERF_LIMIT_PERCENT)) ? "met" : "missed";
      check(added <= real'(PERF_LIMIT_PERCENT),
            $sformatf("%s, %s: %0d cycles, %0.1f%% above %0d, more than %0d%%", kernel, fault, cycles, added,
                      base_cycles, PERF_LIMIT_PERCENT));
      check(unmarked == 0, $sformatf("%s, %s: FALLBACK_UNMARKED %0d on bundles the engine did not mark", kernel,
                                     fault, unmarked));
      if (unmarked != 0) verdict = {verdict, ", unmarked fallback"};
      if (expected_marked >= 0) begin
        check(marked == expected_marked, $sformatf("%s, %s: ENGINE_MARKED %0d, the schedule has %0d bundles that split",
                                                   kernel, fault, marked, expected_marked));
        if (marked != expected_marked) verdict = {verdict, ", marks differ"};
      end
    end

    // compared pairs against the operations that the image issues
    duplication = "-\t-\t-\t-\t-\t-\t-";
    if (mode == "dup") begin
      reg_read(repair_reg(core, `PG_REP_DUP_PAIRS), pairs);
      reg_read(repair_reg(core, `PG_REP_DUP_MISMATCHES), mismatches);
      reg_read(repair_reg(core, `PG_REP_DUP_PARTICIPANTS), participants);
      ops = perf_ops(kernel_cases[core], core);
      check(ops.why == "", $sformatf("%s, %s: operations not counted, %s", kernel, fault, ops.why));
      check(mismatches == 0, $sformatf("%s, %s: DUP_MISMATCHES %0d without a field fault", kernel, fault, mismatches));
      check(pairs == perf_pairs_expected(core),
            $sformatf("%s, %s: DUP_PAIRS %0d, the checker expects %0d", kernel, fault, pairs,
                      perf_pairs_expected(core)));
      if (mismatches != 0) verdict = {verdict, ", mismatches"};
      if (ops.why != "") verdict = {verdict, ", operations not counted"};
      duplication = $sformatf("%0d\t%0d\t%0d\t%0.1f\t%0d\t%0d\t%0h", pairs, mismatches, ops.issued,
                              (ops.issued == 0) ? 0.0 : 100.0 * real'(pairs) / real'(ops.issued), ops.body_duplicated,
                              ops.body, participants);
    end
    $fdisplay(perf_file, "%s\t%s\t%s\t%0d\t%0d\t%0.1f\t%0d\t%0d\t%0d\t%0d\t%s\t%s", kernel, mode, fault, cycles,
              base_cycles, added, fallback, unmarked, reroutes, marked, verdict, duplication);
  endtask

  // engine mode boots with REPAIR_CFG.REBIND and the router in reroute-and-split mode, delay mode
  // without rebinding and the router in delay-only mode, and dup mode as engine mode with
  // DUP_CTRL.ENABLE set on every core. Every case is one faulty operator that has a healthy twin
  // of its class in the core, and the cores take one case each per boot. In engine and dup mode
  // ENGINE_MARKED of every case must equal the count of bundles that split under some fault.
  task automatic test_kernel_perf();
    string kernel;
    string mode;
    string path;
    bit delay_only;
    bit [31:0] dup_ctrl;
    bit ok;
    perf_case_t cases[$];
    perf_case_t none[$];
    bit [31:0] base_cycles;
    bit [31:0] value;
    if (!kernel_build_fits()) return;
    if (!$value$plusargs("KERNEL=%s", kernel)) kernel = "fir16";
    if (!$value$plusargs("PERF_MODE=%s", mode)) mode = "engine";
    if (!$value$plusargs("PERF_OUT=%s", path)) path = "kernel_perf.tsv";
    delay_only = (mode == "delay");
    dup_ctrl = (mode == "dup") ? PERF_DUP_ENABLE : 32'h0;
    perf_dup_watch = (mode == "dup");
    perf_file = $fopen(path, "w");
    if (perf_file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end

    // empty map: the router adds nothing, and every core takes the same cycles
    perf_boot(kernel, delay_only, none, 0, ok, dup_ctrl);
    if (!ok) begin
      perf_row(kernel, mode, "none", 0, 0, 0);
      $fclose(perf_file);
      return;
    end
    reg_read(core_reg(0, `PG_CORE_CYCLES), base_cycles);
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(core_reg(core, `PG_CORE_CYCLES), value);
      check(value == base_cycles, $sformatf("%s with an empty map: core %0d CYCLES %0d, core 0 %0d", kernel, core,
                                            value, base_cycles));
      reg_read(core_reg(core, `PG_CORE_INTERLOCK), value);
      check(value == 0, $sformatf("%s with an empty map: core %0d INTERLOCK %0d", kernel, core, value));
    end
    perf_row(kernel, mode, "none", 0, base_cycles, 1);

    if (mode == "engine" && $value$plusargs("PERF_BUNDLES=%s", path)) begin
      int bundles_file;
      bundles_file = $fopen(path, "w");
      if (bundles_file == 0) begin
        fail($sformatf("cannot open %s", path));
      end else begin
        $fwrite(bundles_file, "%s", kernel_cases[0].loop_summary(NUM_UNITS));
        $fwrite(bundles_file, "%s", kernel_cases[0].split_bundles());
        $fclose(bundles_file);
      end
    end

    perf_cases(cases);
    for (int first = 0; first < cases.size(); first += NUM_CORES) begin
      perf_boot(kernel, delay_only, cases, first, ok, dup_ctrl);
      for (int core = 0; core < NUM_CORES && first + core < cases.size(); core++)
        perf_row(kernel, mode, $sformatf("unit %0d %s", cases[first+core].unit,
                                         operator_name(cases[first+core].operator_index)), core, base_cycles, ok,
                 kernel_cases[core].marked_count('{cases[first+core].unit, cases[first+core].operator_index}));
    end
    $fclose(perf_file);
  endtask
