  typedef struct {
    int unit;
    int operator_index;
  } perf_case_t;

  localparam int PERF_LIMIT_PERCENT = 15;
  localparam bit [39:0] PERF_STUCK_BIT = 40'h10;

  int perf_file = 0;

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
  task automatic perf_boot(string kernel, bit delay_only, perf_case_t cases[$], int first, output bit ok);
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
    real added;
    string verdict;
    if (!ok) begin
      $fdisplay(perf_file, "%s\t%s\t%s\t-\t%0d\t-\t-\t-\t-\t-\tnot run, boot or comparison failed", kernel, mode, fault,
                base_cycles);
      return;
    end
    reg_read(core_reg(core, `PG_CORE_CYCLES), cycles);
    reg_read(repair_reg(core, `PG_REP_FALLBACK), fallback);
    reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
    reg_read(repair_reg(core, `PG_REP_REROUTES), reroutes);
    reg_read(repair_reg(core, `PG_REP_ENGINE_MARKED), marked);
    added = (base_cycles == 0) ? 0.0 : 100.0 * (real'(cycles) - real'(base_cycles)) / real'(base_cycles);
    verdict = "reported";
    if (mode == "engine") begin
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
    $fdisplay(perf_file, "%s\t%s\t%s\t%0d\t%0d\t%0.1f\t%0d\t%0d\t%0d\t%0d\t%s", kernel, mode, fault, cycles, base_cycles,
              added, fallback, unmarked, reroutes, marked, verdict);
  endtask

  // engine mode boots with REPAIR_CFG.REBIND and the router in reroute-and-split mode, delay mode
  // without rebinding and the router in delay-only mode. Every case is one faulty operator that
  // has a healthy twin of its class in the core, and the cores take one case each per boot. In
  // engine mode ENGINE_MARKED of every case must equal the count of bundles that split under
  // some fault.
  task automatic test_kernel_perf();
    string kernel;
    string mode;
    string path;
    bit delay_only;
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
    perf_file = $fopen(path, "w");
    if (perf_file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end

    // empty map: the router adds nothing, and every core takes the same cycles
    perf_boot(kernel, delay_only, none, 0, ok);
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

    if (!delay_only && $value$plusargs("PERF_BUNDLES=%s", path)) begin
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
      perf_boot(kernel, delay_only, cases, first, ok);
      for (int core = 0; core < NUM_CORES && first + core < cases.size(); core++)
        perf_row(kernel, mode, $sformatf("unit %0d %s", cases[first+core].unit,
                                         operator_name(cases[first+core].operator_index)), core, base_cycles, ok,
                 kernel_cases[core].marked_count('{cases[first+core].unit, cases[first+core].operator_index}));
    end
    $fclose(perf_file);
  endtask
