  // the entry bundle issues in the third counted cycle
  localparam int SCHEDULE_ENTRY_CYCLES = 2;
  // the core reports halted in the fifth cycle after the last operation issues, or in the cycle
  // after the HALT if that is later
  localparam int SCHEDULE_LAST_OPERATION_CYCLES = 5;

  typedef struct {
    int entry_cycles;
    int setup_bundles;
    int loop_bundles;
    int drain_bundles;
    int wait_cycles;
    int halt_cycles;
    int total;
    string loops;
  } schedule_cycles_t;

  function automatic string schedule_cycles_text(schedule_cycles_t count);
    return $sformatf("entry %0d + setup %0d + loops %0d (%s) + drain %0d + waits %0d + halt %0d = %0d",
                     count.entry_cycles, count.setup_bundles, count.loop_bundles, count.loops, count.drain_bundles,
                     count.wait_cycles, count.halt_cycles, count.total);
  endfunction

  function automatic bit bundle_has_operation(bundle_t bundle, int num_units);
    for (int unit = 0; unit < num_units; unit++) begin
      int op_class;
      op_class = f_class(bundle_get(bundle, unit));
      if (op_class != CLASS_NOP && op_class != CLASS_CTRL) return 1;
    end
    return 0;
  endfunction

  // CYCLES of a fault-free run of the kernel's program; 0 with a reason when the program is not
  // straight-line code with counted loops, which the rule does not cover
  function automatic bit schedule_cycles(pg_kernel_case kernel, output schedule_cycles_t count, output string why);
    pg_program prog;
    loop_report_t loops[$];
    bit in_body[int];
    int halt_index;
    int last_body_end;
    int last_operation;
    int distance;
    prog = kernel.prog;
    loops = kernel.builder.loops;
    count.setup_bundles = 0;
    count.loop_bundles = 0;
    count.drain_bundles = 0;
    count.loops = "";
    why = "";

    // control operations: loop set-ups and one HALT
    halt_index = -1;
    foreach (prog.bundles[index]) begin
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        op = bundle_get(prog.bundles[index], unit);
        if (f_class(op) != CLASS_CTRL) continue;
        if (f_op(op) == CTRL_HALT && halt_index < 0) begin
          halt_index = index;
        end else if (f_op(op) != CTRL_LOOP) begin
          why = $sformatf("bundle %0d holds %s", index, disasm(op));
          return 0;
        end
      end
      if (halt_index >= 0) break;
    end
    if (halt_index < 0) begin
      why = "no HALT";
      return 0;
    end
    if (loops.size() == 0) begin
      why = "no loop in the schedule";
      return 0;
    end

    // each loop body must be the one its set-up names
    last_body_end = -1;
    foreach (loops[index]) begin
      loop_report_t loop;
      int setup_index;
      slot_t setup_op;
      loop = loops[index];
      setup_index = loop.body_start - 3;
      setup_op = (setup_index >= 0) ? bundle_get(prog.bundles[setup_index], 0) : enc_nop();
      if (f_class(setup_op) != CLASS_CTRL || f_op(setup_op) != CTRL_LOOP ||
          f_loop_count(setup_op) != loop.count || setup_index + f_loop_end(setup_op) != loop.body_start +
          loop.body_bundles - 1 || loop.body_start <= last_body_end) begin
        why = $sformatf("loop %s at bundle %0d does not match its set-up in bundle %0d", loop.name, loop.body_start,
                        setup_index);
        return 0;
      end
      for (int body = loop.body_start; body < loop.body_start + loop.body_bundles; body++) in_body[body] = 1;
      last_body_end = loop.body_start + loop.body_bundles - 1;
      count.loop_bundles += loop.body_bundles * loop.count;
      count.loops = {count.loops, (index > 0) ? ", " : "", $sformatf("%0d x %0d", loop.body_bundles, loop.count)};
    end
    if (last_body_end >= halt_index) begin
      why = "a loop body reaches the HALT";
      return 0;
    end

    // straight-line bundles before the last body and between it and the HALT
    for (int index = 0; index < halt_index; index++) begin
      if (in_body.exists(index)) continue;
      if (index < last_body_end) count.setup_bundles++;
      else count.drain_bundles++;
    end

    // HALT issue, then the pipeline empties behind the last operation
    last_operation = -1;
    for (int index = halt_index; index > last_body_end && last_operation < 0; index--)
      if (bundle_has_operation(prog.bundles[index], prog.view.num_units)) last_operation = index;
    if (last_operation < 0) begin
      why = "no operation between the last loop body and the HALT";
      return 0;
    end
    distance = halt_index - last_operation;
    count.halt_cycles = 1 + ((SCHEDULE_LAST_OPERATION_CYCLES - distance > 1) ?
                             SCHEDULE_LAST_OPERATION_CYCLES - distance : 1);

    count.entry_cycles = SCHEDULE_ENTRY_CYCLES;
    count.wait_cycles = static_waits(prog);
    count.total = count.entry_cycles + count.setup_bundles + count.loop_bundles + count.drain_bundles +
                  count.wait_cycles + count.halt_cycles;
    return 1;
  endfunction

  function automatic int operator_index_of(string name);
    case (name.tolower())
      "alu": return `PG_OPERATOR_ALU;
      "shift": return `PG_OPERATOR_SHIFT;
      "mac": return `PG_OPERATOR_MAC;
      default: return -1;
    endcase
  endfunction

  // lines of the list for one kernel: kernel, unit, operator
  function automatic bit kernel_target_cases(string kernel, ref perf_case_t cases[$]);
    string path;
    int file;
    int line_number;
    cases.delete();

    if (!$value$plusargs("KERNEL_TARGET_LIST=%s", path)) begin
      fail("no run list given (+KERNEL_TARGET_LIST)");
      return 0;
    end

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open the run list %s", path));
      return 0;
    end

    line_number = 0;
    while (!$feof(file)) begin
      string line;
      string name;
      string operator_name;
      int unit;
      int operator_index;

      line = "";
      if ($fgets(line, file) == 0) break;
      line_number++;
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r" || line[line.len()-1] == " "))
        line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s", name, unit, operator_name) != 3) begin
        fail($sformatf("%s line %0d not understood: %s", path, line_number, line));
        $fclose(file);
        return 0;
      end
      if (name != kernel) continue;
      operator_index = operator_index_of(operator_name);
      if (operator_index < 0 || unit < 0 || unit >= NUM_UNITS) begin
        fail($sformatf("%s line %0d: no unit %0d or operator %s", path, line_number, unit, operator_name));
        $fclose(file);
        return 0;
      end
      cases.push_back('{unit, operator_index});
    end
    $fclose(file);

    if (cases.size() == 0) begin
      fail($sformatf("%s lists no case of %s", path, kernel));
      return 0;
    end
    if (cases.size() >= NUM_CORES) begin
      fail($sformatf("%s lists %0d cases of %s, which leaves no fault-free core of %0d", path, cases.size(), kernel,
                     NUM_CORES));
      return 0;
    end
    return 1;
  endfunction

  // one boot with engine repair per kernel: the faults of the run list on cores 0, 1, ... in list
  // order, the next core fault-free
  task automatic test_kernel_target(string kernel);
    perf_case_t cases[$];
    schedule_cycles_t rule;
    string why;
    bit ok;
    if (!kernel_build_fits()) return;
    if (!kernel_target_cases(kernel, cases)) return;

    // every case a single operator with a healthy twin of its class
    foreach (cases[index]) begin
      int units;
      units = 0;
      for (int unit = 0; unit < NUM_UNITS; unit++) units += int'(views[index].ops[unit][cases[index].operator_index]);
      if (!views[index].ops[cases[index].unit][cases[index].operator_index] || units < 2) begin
        fail($sformatf("%s: core %0d has no twin for the %s of unit %0d", kernel, index,
                       operator_name(cases[index].operator_index), cases[index].unit));
        return;
      end
    end

    perf_boot(kernel, 0, cases, 0, ok);
    if (!ok) begin
      fail($sformatf("%s: the boot or the comparison with the model did not complete", kernel));
      return;
    end

    for (int core = 0; core < NUM_CORES; core++) begin
      kernel_counts_t counts;
      bit [31:0] fallback;
      bit [31:0] unmarked;
      bit [31:0] reroutes;
      bit [31:0] marked;
      string fault;
      if (!schedule_cycles(kernel_cases[core], rule, why)) begin
        fail($sformatf("%s core %0d: the cycle-count rule does not cover the schedule, %s", kernel, core, why));
        continue;
      end
      kernel_read_counts(core, counts);
      reg_read(repair_reg(core, `PG_REP_FALLBACK), fallback);
      reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);
      reg_read(repair_reg(core, `PG_REP_REROUTES), reroutes);
      reg_read(repair_reg(core, `PG_REP_ENGINE_MARKED), marked);
      check(unmarked == 0, $sformatf("%s core %0d: FALLBACK_UNMARKED %0d", kernel, core, unmarked));

      if (core < cases.size()) begin
        fault = $sformatf("unit %0d %s", cases[core].unit, operator_name(cases[core].operator_index));
        check(100 * longint'(counts.cycles) <= longint'(100 + PERF_LIMIT_PERCENT) * longint'(rule.total),
              $sformatf("%s core %0d, %s: CYCLES %0d, more than %0d%% above the fault-free %0d", kernel, core, fault,
                        counts.cycles, PERF_LIMIT_PERCENT, rule.total));
      end else begin
        fault = "fault-free";
        check(counts.cycles == rule.total, $sformatf("%s core %0d fault-free: CYCLES %0d, the rule gives %0d", kernel,
                                                     core, counts.cycles, rule.total));
        check(counts.interlock == 0 && counts.hold_bank == 0 && counts.hold_merge == 0 && reroutes == 0 &&
              fallback == 0, $sformatf("%s core %0d fault-free: INTERLOCK %0d, HOLD_BANK %0d, HOLD_MERGE %0d, REROUTES %0d, FALLBACK_CYCLES %0d",
                                       kernel, core, counts.interlock, counts.hold_bank, counts.hold_merge, reroutes,
                                       fallback));
      end
      note($sformatf("%s core %0d, %s: CYCLES %0d, %0.1f%% above the rule, REROUTES %0d, FALLBACK_CYCLES %0d, ENGINE_MARKED %0d",
                     kernel, core, fault, counts.cycles, 100.0 * (real'(counts.cycles) - real'(rule.total)) /
                     real'(rule.total), reroutes, fallback, marked));
    end
    note($sformatf("%s fault-free count: %s", kernel, schedule_cycles_text(rule)));
  endtask

  task automatic test_kernel_target_fir16();
    test_kernel_target("fir16");
  endtask

  task automatic test_kernel_target_fir32();
    test_kernel_target("fir32");
  endtask

  task automatic test_kernel_target_fft();
    test_kernel_target("fft");
  endtask

  task automatic test_kernel_target_dct();
    test_kernel_target("dct");
  endtask
