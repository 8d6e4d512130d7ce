  // The duplication checker (u_dup_checker in every pg_core) predicts the compared pairs and must be
  // told while a test plants a field fault. Its members are reached only while this is set.
  localparam bit DUP_CHECKER_BOUND = 1'b1;

  localparam bit [31:0] DUP_ENABLE = 32'h1;
  localparam bit [31:0] DUP_ENABLE_HALT = 32'h3;

  // Directed programs: r10 to r17 are loaded from the data image at data TCM offset 0 through r0,
  // which stays zero because these boots run no self-test.
  localparam int DUP_REG_FIRST = 10;
  localparam int DUP_REG_MARKER = 17;
  localparam bit [31:0] DUP_VALUES[8] = '{32'h1234_5678, 32'h0F0F_3C3C, 32'h0000_2A05, 32'h0000_0137,
                                          32'hFFFF_8001, 32'h0000_7FFF, 32'h5A5A_00C3, 32'h0000_4D21};
  localparam int DUP_FILL_AREA = 'h100;
  localparam int DUP_TRAIL_AREA = 'h180;
  localparam int DUP_TRAIL_BUNDLES = 10;
  localparam int DUP_SPIN_PASSES = 400;
  localparam bit [39:0] DUP_STUCK_MASK = 40'h00_0000_0FF0;
  localparam int DUP_ALU_BOUND = 4;
  localparam int DUP_MAC_BOUND = 5;

  // run counters compared between a run with duplication off and one with it on
  localparam int DUP_COUNTERS = 11;

  typedef struct {
    int address;
    int primary;
    int duplicate;
    int operator_index;
  } dup_pair_t;

  // a field fault: planted by the fault plant after boot and never written into the map
  typedef struct {
    int kind;
    int unit;
    int index;
    int producer;
    int path;
    bit [39:0] mask;
    bit [39:0] value;
    int mac_nets;
  } dup_field_t;

  typedef struct {
    bit [31:0] control;
    bit [31:0] status;
    bit [31:0] pairs;
    bit [31:0] mismatches;
    bit [31:0] record;
    bit [31:0] suspect;
    bit [31:0] participants;
  } dup_report_t;

  pg_program       dup_prog;
  pg_fault_set     dup_map;
  int              dup_spin_at = -1;
  bit              dup_consumers[int];
  bit              dup_prediction_reported = 0;
  bit              dup_debug_open = 0;

  bit [31:0]       dup_counts[2][NUM_CORES][DUP_COUNTERS];
  longint unsigned dup_issues[2][NUM_CORES][$];
  bit [31:0]       dup_reg_writes[2][NUM_CORES][OBSERVED_REGS][$];
  bit              dup_pred_writes[2][NUM_CORES][8][$];
  bit [39:0]       dup_acc_writes[2][NUM_CORES][4][$];
  axi_beat_t       dup_axi_writes[2][$];

  // event pulses of each core, and the checker's members
  for (genvar core = 0; core < `PG_MAX_CORES; core++) begin : g_dup_probe
    if (core < NUM_CORES) begin : g_present
      int unsigned events = 0;

      always @(posedge clk) begin
        if (rst_n !== 1'b1) events <= 0;
        else if (dut.g_core[core].u_core.dup_event === 1'b1) events <= events + 1;
      end
    end else begin : g_present
      int unsigned events = 0;
    end

    if (DUP_CHECKER_BOUND && core < NUM_CORES) begin : g_checker
      function automatic int unsigned pairs_expected();
        return dut.g_core[core].u_core.u_dup_checker.pairs_expected;
      endfunction

      function automatic void mismatch_expected(bit value);
        dut.g_core[core].u_core.u_dup_checker.mismatch_expected_ok = value;
      endfunction
    end else begin : g_checker
      function automatic int unsigned pairs_expected();
        return 0;
      endfunction

      function automatic void mismatch_expected(bit value);
      endfunction
    end
  end

  function automatic int unsigned dup_events(int core);
    case (core)
      0: return g_dup_probe[0].g_present.events;
      1: return g_dup_probe[1].g_present.events;
      2: return g_dup_probe[2].g_present.events;
      3: return g_dup_probe[3].g_present.events;
      4: return g_dup_probe[4].g_present.events;
      5: return g_dup_probe[5].g_present.events;
      6: return g_dup_probe[6].g_present.events;
      default: return g_dup_probe[7].g_present.events;
    endcase
  endfunction

  function automatic int unsigned dup_pairs_expected(int core);
    case (core)
      0: return g_dup_probe[0].g_checker.pairs_expected();
      1: return g_dup_probe[1].g_checker.pairs_expected();
      2: return g_dup_probe[2].g_checker.pairs_expected();
      3: return g_dup_probe[3].g_checker.pairs_expected();
      4: return g_dup_probe[4].g_checker.pairs_expected();
      5: return g_dup_probe[5].g_checker.pairs_expected();
      6: return g_dup_probe[6].g_checker.pairs_expected();
      default: return g_dup_probe[7].g_checker.pairs_expected();
    endcase
  endfunction

  function automatic void dup_expect_mismatch(int core, bit value);
    case (core)
      0: g_dup_probe[0].g_checker.mismatch_expected(value);
      1: g_dup_probe[1].g_checker.mismatch_expected(value);
      2: g_dup_probe[2].g_checker.mismatch_expected(value);
      3: g_dup_probe[3].g_checker.mismatch_expected(value);
      4: g_dup_probe[4].g_checker.mismatch_expected(value);
      5: g_dup_probe[5].g_checker.mismatch_expected(value);
      6: g_dup_probe[6].g_checker.mismatch_expected(value);
      default: g_dup_probe[7].g_checker.mismatch_expected(value);
    endcase
  endfunction

  // DUP_PAIRS against the checker; a run without the checker cannot be checked and fails
  function automatic void dup_check_prediction(int core, bit [31:0] pairs, string where);
    if (!DUP_CHECKER_BOUND) begin
      if (!dup_prediction_reported)
        fail($sformatf("%s: the duplication checker is not bound, so DUP_PAIRS has no prediction", where));
      dup_prediction_reported = 1;
      return;
    end
    check(pairs == 32'(dup_pairs_expected(core)), $sformatf("%s: DUP_PAIRS %0d, the duplication checker predicts %0d",
                                                           where, pairs, dup_pairs_expected(core)));
  endfunction

  // register access
  task automatic dup_write_ctrl(bit [31:0] value);
    bit [31:0] read_back;
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_write(repair_reg(core, `PG_REP_DUP_CTRL), value);
      reg_read(repair_reg(core, `PG_REP_DUP_CTRL), read_back);
      check(read_back == value, $sformatf("core %0d DUP_CTRL reads 0x%08h, written 0x%08h", core, read_back, value));
    end
  endtask

  task automatic dup_read_report(int core, output dup_report_t report);
    reg_read(repair_reg(core, `PG_REP_DUP_CTRL), report.control);
    reg_read(repair_reg(core, `PG_REP_DUP_STATUS), report.status);
    reg_read(repair_reg(core, `PG_REP_DUP_PAIRS), report.pairs);
    reg_read(repair_reg(core, `PG_REP_DUP_MISMATCHES), report.mismatches);
    reg_read(repair_reg(core, `PG_REP_DUP_RECORD), report.record);
    reg_read(repair_reg(core, `PG_REP_DUP_SUSPECT), report.suspect);
    reg_read(repair_reg(core, `PG_REP_DUP_PARTICIPANTS), report.participants);
  endtask

  function automatic bit [31:0] dup_operator_bit(int unit, int operator_index);
    return 32'h1 << (3 * unit + operator_index);
  endfunction

  function automatic bit [31:0] dup_mix_bits(int core);
    bit [31:0] bits;
    bits = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++)
      for (int operator_index = 0; operator_index < 3; operator_index++)
        if (views[core].ops[unit][operator_index]) bits |= dup_operator_bit(unit, operator_index);
    return bits;
  endfunction

  // IRQ_STATUS bit 7 and IRQ_PENDING bit 25
  task automatic dup_check_events(bit expected, string where);
    bit [31:0] value;
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[`PG_IRQ_STATUS_DUP] == expected, $sformatf("%s: IRQ_STATUS 0x%02h, bit 7 expected %0d", where, value,
                                                          expected));
    reg_read(`PG_REG_IRQ_PENDING, value);
    check(value[`PG_IRQ_SRC_DUP] == expected, $sformatf("%s: IRQ_PENDING 0x%08h, bit 25 expected %0d", where, value,
                                                       expected));
  endtask

  // a run without mismatch: nothing recorded, and with duplication on some pairs, none on an
  // operator that the map marks faulty
  task automatic dup_check_clean(int core, bit enabled, string where);
    dup_report_t report;
    bit [31:0] fmap_op;
    bit [31:0] allowed;
    dup_read_report(core, report);
    reg_read(repair_reg(core, `PG_REP_FMAP_OP), fmap_op);
    check(report.control == (enabled ? DUP_ENABLE : 32'h0), $sformatf("%s: DUP_CTRL 0x%08h", where, report.control));
    check(report.status == 0 && report.mismatches == 0 && report.record == 0 && report.suspect == 0,
          $sformatf("%s: DUP_STATUS 0x%0h, DUP_MISMATCHES %0d, DUP_RECORD 0x%08h, DUP_SUSPECT 0x%08h, expected none",
                    where, report.status, report.mismatches, report.record, report.suspect));
    check(dup_events(core) == 0, $sformatf("%s: %0d duplicate mismatch events", where, dup_events(core)));
    if (!enabled) begin
      check(report.pairs == 0 && report.participants == 0,
            $sformatf("%s with duplication off: DUP_PAIRS %0d, DUP_PARTICIPANTS 0x%08h", where, report.pairs,
                      report.participants));
      if (DUP_CHECKER_BOUND)
        check(dup_pairs_expected(core) == 0, $sformatf("%s with duplication off: the checker predicts %0d pairs",
                                                       where, dup_pairs_expected(core)));
      return;
    end
    check(report.pairs > 0, $sformatf("%s: no pair compared", where));
    dup_check_prediction(core, report.pairs, where);
    allowed = dup_mix_bits(core) & ~fmap_op;
    check(report.participants != 0 && (report.participants & ~allowed) == 0,
          $sformatf("%s: DUP_PARTICIPANTS 0x%08h, operators present and healthy 0x%08h", where, report.participants,
                    allowed));
    note($sformatf("%s: DUP_PAIRS %0d, DUP_PARTICIPANTS 0x%08h", where, report.pairs, report.participants));
  endtask

  // the fault map as it was written before boot
  task automatic dup_check_map(int core, pg_fault_set set, string where);
    bit [31:0] value;
    reg_read(repair_reg(core, `PG_REP_FMAP_OP), value);
    check(value == set.fmap_op, $sformatf("%s: FMAP_OP 0x%08h, written 0x%08h", where, value, set.fmap_op));
    reg_read(repair_reg(core, `PG_REP_FMAP_MUX), value);
    check(value == set.fmap_mux, $sformatf("%s: FMAP_MUX 0x%08h, written 0x%08h", where, value, set.fmap_mux));
    for (int consumer = 0; consumer < `PG_MAX_UNITS; consumer++) begin
      reg_read(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), value);
      check(value == set.fmap_path[consumer], $sformatf("%s: FMAP_PATH_%0d 0x%08h, written 0x%08h", where, consumer,
                                                        value, set.fmap_path[consumer]));
    end
  endtask

  // Both runs of a comparison must see the same memory and host timing, so the random streams of
  // the AXI memory and the host restart at the same point after reset.
  function automatic void dup_reseed();
    pg_rng memory_rng;
    pg_rng host_rng;
    memory_rng = new(test_seed * 32'd7919 + 32'd17);
    host_rng = new(test_seed * 32'd104729 + 32'd5);
    u_mem.rng = memory_rng;
    u_host.rng = host_rng;
  endfunction

  // boot as boot_cluster does, with DUP_CTRL of every core written in the same place in every run
  task automatic dup_boot_start(int method, bit [31:0] dup_ctrl);
    install_tasks(TABLE_ADDR);
    if (method == BOOT_STRAP) refuse_strap_with_faults();
    boot_auto <= (method == BOOT_STRAP);
    boot_table_addr <= (method == BOOT_STRAP) ? TABLE_ADDR : 32'h0;
    reset_cluster();
    dup_reseed();
    if (method != BOOT_STRAP) configure_repair();
    dup_write_ctrl(dup_ctrl);
    case (method)
      BOOT_STRAP: begin
        // the strap boot is already running, so the write must have come before any release
        for (int core = 0; core < NUM_CORES; core++) begin
          bit [31:0] state;
          reg_read(core_reg(core, `PG_CORE_STATE), state);
          check(!state[4], $sformatf("core %0d runs before DUP_CTRL was written: STATE 0x%02h", core, state));
        end
        model.boot_from_table(TABLE_ADDR);
      end
      BOOT_FETCH: begin
        reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
        reg_write(`PG_REG_CTRL, 32'h2);
        model.boot_from_table(TABLE_ADDR);
      end
      default: begin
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
    endcase
  endtask

  task automatic dup_boot_and_run(int method, bit [31:0] dup_ctrl, output bit ok);
    bit [7:0] mask;
    dup_boot_start(method, dup_ctrl);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    mask = expected_tasks_ended();
    check(mask != 0, "model ended no task");
    wait_tasks_ended(mask, ok);
  endtask

  // counters, issue cycles, state writes and AXI writes of one run
  function automatic bit [31:0] dup_counter_address(int core, int index);
    case (index)
      0: return core_reg(core, `PG_CORE_CYCLES);
      1: return core_reg(core, `PG_CORE_BUNDLES);
      2: return core_reg(core, `PG_CORE_INTERLOCK);
      3: return core_reg(core, `PG_CORE_HOLD_BANK);
      4: return core_reg(core, `PG_CORE_HOLD_MERGE);
      5: return core_reg(core, `PG_CORE_HOLD_REMOTE);
      6: return core_reg(core, `PG_CORE_HOLD_EXT);
      7: return repair_reg(core, `PG_REP_REROUTES);
      8: return repair_reg(core, `PG_REP_FALLBACK);
      9: return repair_reg(core, `PG_REP_FALLBACK_UNMARKED);
      default: return repair_reg(core, `PG_REP_ENGINE_MARKED);
    endcase
  endfunction

  function automatic string dup_counter_name(int index);
    string names[DUP_COUNTERS];
    names = '{"CYCLES", "BUNDLES", "INTERLOCK", "HOLD_BANK", "HOLD_MERGE", "HOLD_REMOTE", "HOLD_EXT", "REROUTES",
              "FALLBACK_CYCLES", "FALLBACK_UNMARKED", "ENGINE_MARKED"};
    return names[index];
  endfunction

  task automatic dup_snapshot(int pass);
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int index = 0; index < DUP_COUNTERS; index++)
        reg_read(dup_counter_address(core, index), dup_counts[pass][core][index]);
      dup_issues[pass][core].delete();
      for (int index = 0; index < observed_issue_cycles[core].size(); index++)
        dup_issues[pass][core].push_back(observed_issue_cycles[core][index] - release_cycle);
      for (int r = 0; r < OBSERVED_REGS; r++) dup_reg_writes[pass][core][r] = observed_regs[core][r];
      for (int p = 0; p < 8; p++) dup_pred_writes[pass][core][p] = observed_preds[core][p];
      for (int a = 0; a < 4; a++) dup_acc_writes[pass][core][a] = observed_accs[core][a];
    end
    dup_axi_writes[pass].delete();
    foreach (u_mem.write_log[index]) begin
      axi_beat_t beat;
      beat = u_mem.write_log[index];
      beat.cycle = beat.cycle - release_cycle;
      dup_axi_writes[pass].push_back(beat);
    end
  endtask

  // the run with duplication on against the one with it off: same cycles, same issue cycles,
  // same writes in the same order
  function automatic void dup_compare_passes(string what);
    for (int core = 0; core < NUM_CORES; core++) begin
      string where;
      int differ;
      where = $sformatf("%s, core %0d", what, core);
      for (int index = 0; index < DUP_COUNTERS; index++)
        check(dup_counts[1][core][index] == dup_counts[0][core][index],
              $sformatf("%s: %s %0d with duplication on, %0d with it off", where, dup_counter_name(index),
                        dup_counts[1][core][index], dup_counts[0][core][index]));

      differ = -1;
      for (int index = 0; index < dup_issues[0][core].size() && index < dup_issues[1][core].size(); index++)
        if (dup_issues[0][core][index] != dup_issues[1][core][index]) begin
          differ = index;
          break;
        end
      if (differ >= 0)
        fail($sformatf("%s: bundle %0d issues in cycle %0d after reset with duplication on, %0d with it off", where,
                       differ, dup_issues[1][core][differ], dup_issues[0][core][differ]));
      else
        check(dup_issues[0][core].size() == dup_issues[1][core].size(),
              $sformatf("%s: %0d bundles issued with duplication on, %0d with it off", where,
                        dup_issues[1][core].size(), dup_issues[0][core].size()));

      differ = -1;
      for (int r = 0; r < OBSERVED_REGS; r++)
        if (dup_reg_writes[0][core][r] != dup_reg_writes[1][core][r] && differ < 0) differ = r;
      check(differ < 0, $sformatf("%s: the writes of r%0d differ between the runs", where, differ));
      differ = -1;
      for (int p = 0; p < 8; p++) if (dup_pred_writes[0][core][p] != dup_pred_writes[1][core][p] && differ < 0) differ = p;
      check(differ < 0, $sformatf("%s: the writes of p%0d differ between the runs", where, differ));
      differ = -1;
      for (int a = 0; a < 4; a++) if (dup_acc_writes[0][core][a] != dup_acc_writes[1][core][a] && differ < 0) differ = a;
      check(differ < 0, $sformatf("%s: the writes of a%0d differ between the runs", where, differ));
    end

    if (dup_axi_writes[0].size() != dup_axi_writes[1].size()) begin
      fail($sformatf("%s: %0d AXI write beats with duplication on, %0d with it off", what, dup_axi_writes[1].size(),
                     dup_axi_writes[0].size()));
    end else begin
      int differ;
      differ = -1;
      for (int index = 0; index < dup_axi_writes[0].size(); index++) begin
        axi_beat_t off;
        axi_beat_t on;
        off = dup_axi_writes[0][index];
        on = dup_axi_writes[1][index];
        if ({off.id, off.addr, off.data, off.strb, off.resp} != {on.id, on.addr, on.data, on.strb, on.resp} ||
            off.cycle != on.cycle) begin
          differ = index;
          break;
        end
      end
      check(differ < 0, $sformatf("%s: AXI write beat %0d differs between the runs (address 0x%08h, cycle %0d off, %0d on)",
                                  what, differ, (differ >= 0) ? dup_axi_writes[0][differ].addr : 32'h0,
                                  (differ >= 0) ? dup_axi_writes[0][differ].cycle : 0,
                                  (differ >= 0) ? dup_axi_writes[1][differ].cycle : 0));
    end
  endfunction

  // every core clean after a run, and neither the host event nor the source raised
  task automatic dup_check_run_clean(int pass, string what);
    for (int core = 0; core < NUM_CORES; core++)
      dup_check_clean(core, pass == 1, $sformatf("%s, duplication %s, core %0d", what, pass ? "on" : "off", core));
    dup_check_events(0, $sformatf("%s, duplication %s", what, pass ? "on" : "off"));
  endtask

  // faults of the kernel target runs: the list that +KERNEL_TARGET_LIST names, or the one in the tree
  function automatic bit dup_kernel_cases(string kernel, ref perf_case_t cases[$]);
    string path;
    int file;
    cases.delete();
    if (!$value$plusargs("KERNEL_TARGET_LIST=%s", path)) path = "dv/tests/kernel_target_runs.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open the kernel target list %s", path));
      return 0;
    end
    while (!$feof(file)) begin
      string line;
      string name;
      string operator_text;
      int unit;
      int operator_index;
      line = "";
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s %d %s", name, unit, operator_text) != 3) begin
        fail($sformatf("%s: line not understood: %s", path, line));
        continue;
      end
      if (name != kernel) continue;
      operator_index = operator_index_of(operator_text);
      if (operator_index < 0 || unit < 0 || unit >= NUM_UNITS) begin
        fail($sformatf("%s: no unit %0d or operator %s", path, unit, operator_text));
        continue;
      end
      cases.push_back('{unit, operator_index});
    end
    $fclose(file);
    if (cases.size() == 0 || cases.size() >= NUM_CORES) begin
      fail($sformatf("%s lists %0d cases of %s, expected 1 to %0d", path, cases.size(), kernel, NUM_CORES - 1));
      return 0;
    end
    return 1;
  endfunction

  // one boot of the kernel on every core with engine repair, the listed faults on cores 0, 1, ...
  task automatic dup_kernel_boot(string kernel, perf_case_t cases[$], bit [31:0] dup_ctrl, output bit ok);
    bit [7:0] mask;
    setup_environment();
    u_mem.clear_memory();
    kernel_images(kernel);
    fault_sets_empty(0);
    foreach (cases[core])
      fault_sets[core].add_operator(cases[core].unit, cases[core].operator_index, PERF_STUCK_BIT, PERF_STUCK_BIT);
    u_plant.clear();
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    dup_reseed();
    configure_repair();
    reg_write(`PG_REG_REPAIR_CFG, 32'h2);
    dup_write_ctrl(dup_ctrl);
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

  task automatic dup_kernel(string kernel);
    perf_case_t cases[$];
    bit ok;
    if (!dup_kernel_cases(kernel, cases)) return;
    foreach (cases[core]) begin
      int units;
      units = 0;
      for (int unit = 0; unit < NUM_UNITS; unit++) units += int'(views[core].ops[unit][cases[core].operator_index]);
      if (units < 2) begin
        fail($sformatf("%s: core %0d has no twin for the %s of unit %0d", kernel, core,
                       operator_name(cases[core].operator_index), cases[core].unit));
        return;
      end
    end

    for (int pass = 0; pass < 2; pass++) begin
      string what;
      what = $sformatf("%s, duplication %s", kernel, pass ? "on" : "off");
      dup_kernel_boot(kernel, cases, pass ? DUP_ENABLE : 32'h0, ok);
      if (!ok) begin
        fail($sformatf("%s: the boot or the run did not complete", what));
        return;
      end
      dup_snapshot(pass);
      for (int core = 0; core < NUM_CORES; core++) begin
        schedule_cycles_t rule;
        string why;
        bit [31:0] cycles;
        cycles = dup_counts[pass][core][0];
        if (!schedule_cycles(kernel_cases[core], rule, why)) begin
          fail($sformatf("%s core %0d: the cycle-count rule does not cover the schedule, %s", what, core, why));
          continue;
        end
        if (core < cases.size())
          check(100 * longint'(cycles) <= longint'(100 + PERF_LIMIT_PERCENT) * longint'(rule.total),
                $sformatf("%s core %0d, unit %0d %s: CYCLES %0d, more than %0d%% above the fault-free %0d", what, core,
                          cases[core].unit, operator_name(cases[core].operator_index), cycles, PERF_LIMIT_PERCENT,
                          rule.total));
        else
          check(cycles == 32'(rule.total), $sformatf("%s core %0d fault-free: CYCLES %0d, the rule gives %0d", what,
                                                     core, cycles, rule.total));
        check(dup_counts[pass][core][1] == 32'(model.bundles_executed[core]),
              $sformatf("%s core %0d: BUNDLES %0d, model %0d", what, core, dup_counts[pass][core][1],
                        model.bundles_executed[core]));
        note($sformatf("%s core %0d, %s: CYCLES %0d, BUNDLES %0d, rule %0d", what, core,
                       (core < cases.size()) ? $sformatf("unit %0d %s", cases[core].unit,
                                                         operator_name(cases[core].operator_index)) : "fault-free",
                       cycles, dup_counts[pass][core][1], rule.total));
      end
      dup_check_run_clean(pass, kernel);
    end
    dup_compare_passes(kernel);
  endtask

  // Kernels with duplication off and on, fault-free and after engine repair of a single operator
  // fault with a twin: the same cycles and bundles, the cycles of the schedule, the model's results
  // and pairs without a mismatch.
  task automatic test_dup_zero_cycles();
    string kernels[4];
    if (!kernel_build_fits()) return;
    kernels = '{"fir16", "fir32", "fft", "dct"};
    foreach (kernels[index]) dup_kernel(kernels[index]);
  endtask

  // random programs of every core as test_random draws them
  function automatic void dup_random_images(int unsigned seed);
    pg_rng rng;
    rng = new(seed);
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_random_program generator;
      generator = new(views[core], seed * 1000 + 300 + core, 48 + rng.below(24));
      images[core].take(generator.generate_program(core));
      fill_data(images[core], DATA_BYTES / 4, seed * 77 + core);
      images[core].req[3] = 1'b1;
    end
    u_mem.set_backpressure(40 + rng.below(50));
    u_mem.set_latency(1, 4 + rng.below(12));
    u_host.max_delay = rng.below(4);
  endfunction

  // The random programs run twice, duplication off and then on: the strap boot with its self-test,
  // and a boot through the task registers.
  task automatic test_dup_random();
    for (int variant = 0; variant < 2; variant++) begin
      string what;
      int unsigned seed;
      int method;
      seed = test_seed * 2 + 40 + variant;
      method = (variant == 0) ? BOOT_STRAP : BOOT_REGISTERS;
      what = $sformatf("random programs of seed %0d, %s", seed, (variant == 0) ? "strap boot" : "task registers");
      for (int pass = 0; pass < 2; pass++) begin
        bit ok;
        setup_environment();
        u_mem.clear_memory();
        u_plant.clear();
        dup_random_images(seed);
        dup_boot_and_run(method, pass ? DUP_ENABLE : 32'h0, ok);
        if (!ok) begin
          fail($sformatf("%s, duplication %s: the boot or the run did not complete", what, pass ? "on" : "off"));
          return;
        end
        compare_all();
        dup_snapshot(pass);
        dup_check_run_clean(pass, what);
      end
      dup_compare_passes(what);
    end
  endtask

  // random programs under random repairable fault sets as test_fault_random draws them, in one
  // router mode
  function automatic void dup_fault_images(int unsigned seed, bit delay_only);
    pg_rng rng;
    rng = new(seed * 7919 + 17);
    one_task_per_core();
    fault_sets_empty(delay_only);
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_random_program generator;
      generator = new(views[core], seed * 1000 + 800 + core, 40 + rng.below(16));
      generator.register_pool = rng.percent(70) ? NUM_UNITS + rng.below(6) : 0;
      generator.narrow_memory = rng.percent(50);
      images[core].take(generator.generate_program(core));
      fill_data(images[core], DATA_BYTES / 4, seed * 91 + core);
      images[core].req[3] = 1'b1;
      if (!rng.percent(20)) fault_sets[core].add_random(rng, 1 + rng.below(4), images[core].req);
    end
    u_mem.set_backpressure(20 + rng.below(50));
    u_mem.set_latency(1, 2 + rng.below(10));
    u_host.max_delay = rng.below(3);
  endfunction

  // The same under repairable fault sets written into the map, in both router modes. A duplicate
  // never reaches a marked element, so no pair may mismatch.
  task automatic test_dup_fault_random();
    for (int variant = 0; variant < 2; variant++) begin
      string what;
      int unsigned seed;
      bit delay_only;
      int method;
      seed = test_seed * 2 + 60 + variant;
      delay_only = (variant == 1);
      method = (variant == 0) ? BOOT_FETCH : BOOT_REGISTERS;
      what = $sformatf("random faults of seed %0d, %s", seed, delay_only ? "delay only" : "reroute and split");
      for (int pass = 0; pass < 2; pass++) begin
        bit ok;
        setup_environment();
        u_mem.clear_memory();
        u_plant.clear();
        dup_fault_images(seed, delay_only);
        if (pass == 0)
          for (int core = 0; core < NUM_CORES; core++)
            if (!fault_sets[core].empty()) note($sformatf("%s, core %0d: %s", what, core, fault_sets[core].describe()));
        dup_boot_and_run(method, pass ? DUP_ENABLE : 32'h0, ok);
        if (!ok) begin
          fail($sformatf("%s, duplication %s: the boot or the run did not complete", what, pass ? "on" : "off"));
          return;
        end
        compare_all();
        dup_snapshot(pass);
        dup_check_run_clean(pass, what);
      end
      dup_compare_passes(what);
    end
  endtask

  // directed programs of core 0

  function automatic int dup_operator_of(slot_t op);
    case (f_class(op))
      CLASS_ALU: return OPS_ALU;
      CLASS_SHIFT: return OPS_SHIFT;
      CLASS_MAC: return OPS_MAC;
      default: return -1;
    endcase
  endfunction

  // writes a general register other than by a load (condition 4 of the capability rule)
  function automatic bit dup_writes_register(slot_t op);
    case (f_class(op))
      CLASS_ALU: return f_op(op) != ALU_CMP && f_op(op) != ALU_CMPI;
      CLASS_SHIFT: return 1;
      CLASS_MAC: return f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD;
      default: return 0;
    endcase
  endfunction

  // the register operands of the instruction set's table
  function automatic bit dup_reads_operand(slot_t op, int operand);
    case (f_class(op))
      CLASS_ALU:
        case (f_op(op))
          ALU_RR: return f_fn(op) != FN_MFSR && (operand == `PG_OPERAND_A || f_fn(op) != FN_MOV);
          ALU_MOVI: return 0;
          ALU_CMP: return 1;
          default: return operand == `PG_OPERAND_A;
        endcase
      CLASS_SHIFT: return operand == `PG_OPERAND_A || f_op(op) == SHIFT_RR;
      CLASS_MAC:
        case (f_op(op))
          MAC_ACCRD: return 0;
          MAC_ACCWR: return operand == `PG_OPERAND_A;
          default: return 1;
        endcase
      default: return 0;
    endcase
  endfunction

  // eight empty bundles, during which the field fault is planted, then the operand loads
  function automatic void dup_case_begin();
    setup_environment();
    u_mem.clear_memory();
    u_plant.clear();
    dup_prog = new(views[0]);
    dup_map = new(views[0]);
    dup_spin_at = -1;
    dup_consumers.delete();
    dup_expect_mismatch(0, 0);
    dup_prog.nops(8);
    for (int pair = 0; pair < 4; pair++) begin
      int index;
      index = dup_prog.new_bundle();
      dup_prog.put(index, NUM_UNITS - 2, enc_ldw(DUP_REG_FIRST + 2 * pair, 0, 8 * pair));
      dup_prog.put(index, NUM_UNITS - 1, enc_ldw(DUP_REG_FIRST + 2 * pair + 1, 0, 8 * pair + 4));
    end
    dup_prog.nops(4);
  endfunction

  // a loop of empty bundles that gives the host time between two occurrences of a case
  function automatic void dup_spin();
    int index;
    index = dup_prog.new_bundle();
    dup_prog.put(index, 0, enc_loop(0, DUP_SPIN_PASSES, 3));
    dup_spin_at = index;
    dup_prog.nops(5);
  endfunction

  // One candidate in slot primary and no other. The load-store slots that are neither the primary
  // nor kept idle get stores, so they take no duplicate.
  function automatic int dup_single(int primary, slot_t op, bit [7:0] keep_idle);
    int index;
    index = dup_prog.new_bundle();
    dup_prog.put(index, primary, op);
    for (int unit = NUM_UNITS - 2; unit < NUM_UNITS; unit++)
      if (unit != primary && !keep_idle[unit])
        dup_prog.put(index, unit, enc_stw(DUP_REG_MARKER, 0, DUP_FILL_AREA + 4 * (unit - NUM_UNITS + 2)));
    return index;
  endfunction

  // marks the operator on every idle unit of the bundle but the duplicate, which leaves one pair
  function automatic void dup_restrict(int index, int duplicate, int operator_index);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (unit == duplicate || f_class(bundle_get(dup_prog.bundles[index], unit)) != CLASS_NOP) continue;
      if (views[0].ops[unit][operator_index] && !dup_map.operator_faulty(unit, operator_index))
        dup_map.add_operator(unit, operator_index);
    end
  endfunction

  function automatic int dup_twin(int operator_index);
    for (int unit = 1; unit < NUM_UNITS; unit++) if (views[0].ops[unit][operator_index]) return unit;
    return -1;
  endfunction

  // Pairs of one bundle by the choice rule, for the bundles of these programs: no idle unit has the
  // static capability for two candidates, so the rotation decides nothing, and the map marks
  // operators only, so conditions 2 and 3 hold everywhere.
  function automatic void dup_bundle_pairs(int address, bit [7:0] previous_loads, ref dup_pair_t pairs[$]);
    bundle_t bundle;
    bit [7:0] idle;
    bit stays;
    int candidates[$];
    bundle = dup_prog.bundles[address];
    idle = '0;
    stays = 1;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      slot_t op;
      int operator_index;
      op = bundle_get(bundle, unit);
      operator_index = dup_operator_of(op);
      if (f_class(op) == CLASS_NOP) idle[unit] = 1'b1;
      if (f_class(op) == CLASS_CTRL && unit == 0 &&
          (f_op(op) == CTRL_BR || f_op(op) == CTRL_LOOP || f_op(op) == CTRL_RETI || f_op(op) == CTRL_HALT))
        idle[0] = 1'b1;
      if (operator_index < 0) continue;
      candidates.push_back(unit);
      if (!views[0].ops[unit][operator_index] || dup_map.operator_faulty(unit, operator_index)) stays = 0;
    end
    if (idle == 0 || candidates.size() == 0) return;
    if (!stays) $fatal(1, "dup test bug: bundle %0d has an idle unit and an operation that the router moves", address);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      int picks[$];
      slot_t op;
      if (!idle[unit]) continue;
      foreach (candidates[entry]) begin
        int operator_index;
        operator_index = dup_operator_of(bundle_get(bundle, candidates[entry]));
        if (views[0].ops[unit][operator_index] && !dup_map.operator_faulty(unit, operator_index))
          picks.push_back(candidates[entry]);
      end
      if (picks.size() > 1) $fatal(1, "dup test bug: in bundle %0d the rotation decides the pick of unit %0d", address,
                                   unit);
      if (picks.size() == 0) continue;
      op = bundle_get(bundle, picks[0]);
      if (previous_loads[unit] && dup_writes_register(op)) continue;
      pairs.push_back('{address, picks[0], unit, dup_operator_of(op)});
    end
  endfunction

  // pairs of the program run straight from bundle 0 to last_address or its HALT; the spin body
  // holds no candidate, so its passes add none
  function automatic void dup_predict(int last_address, ref dup_pair_t pairs[$]);
    bit [7:0] previous_loads;
    if (dup_map.fmap_mux != 0) $fatal(1, "dup test bug: the prediction takes no mux faults in the map");
    foreach (dup_map.fmap_path[consumer])
      if (dup_map.fmap_path[consumer] != 0) $fatal(1, "dup test bug: the prediction takes no path faults in the map");
    pairs.delete();
    previous_loads = '0;
    for (int address = 0; address <= last_address && address < dup_prog.size(); address++) begin
      dup_pair_t found[$];
      bit [7:0] loads;
      bit halt;
      dup_bundle_pairs(address, previous_loads, found);
      if (found.size() > 0 && dup_spin_at >= 0 && address == dup_spin_at + 3)
        $fatal(1, "dup test bug: the spin body %0d has a candidate", address);
      foreach (found[entry]) pairs.push_back(found[entry]);
      loads = '0;
      halt = 0;
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        slot_t op;
        op = bundle_get(dup_prog.bundles[address], unit);
        if (f_class(op) == CLASS_MEM && f_op(op) <= MEM_LDBU) loads[unit] = 1'b1;
        if (f_class(op) == CLASS_CTRL && f_op(op) == CTRL_HALT) halt = 1;
      end
      previous_loads = loads;
      if (halt) break;
    end
  endfunction

  // a pair whose two outputs the field fault makes differ
  function automatic bit dup_hit(dup_pair_t pair, dup_field_t field);
    slot_t op;
    op = bundle_get(dup_prog.bundles[pair.address], pair.primary);
    case (field.kind)
      FAULT_OPERATOR:
        return pair.operator_index == field.index && (pair.primary == field.unit || pair.duplicate == field.unit);
      FAULT_MUX: return (pair.primary == field.unit || pair.duplicate == field.unit) && dup_reads_operand(op, field.index);
      default: return pair.duplicate == field.unit && dup_consumers.exists(pair.address);
    endcase
  endfunction

  function automatic void dup_plant(dup_field_t field);
    case (field.kind)
      FAULT_OPERATOR: u_plant.stuck_operator(0, field.unit, field.index, field.mask, field.value, field.mac_nets);
      FAULT_MUX: u_plant.stuck_mux(0, field.unit, field.index, field.mask[31:0], field.value[31:0]);
      default:
        u_plant.stuck_path(0, field.unit, field.index, field.producer, field.path, field.mask[31:0], field.value[31:0]);
    endcase
  endfunction

  function automatic string dup_field_text(dup_field_t field);
    case (field.kind)
      FAULT_OPERATOR: return $sformatf("%s of unit %0d", operator_name(field.index), field.unit);
      FAULT_MUX: return $sformatf("operand %s mux of unit %0d", field.index ? "B" : "A", field.unit);
      default:
        return $sformatf("%s path from unit %0d into operand %s of unit %0d", field.path ? "write-back" : "result",
                         field.producer, field.index ? "B" : "A", field.unit);
    endcase
  endfunction

  function automatic string dup_pair_text(dup_pair_t pair);
    return $sformatf("bundle %0d, %s of unit %0d copied on unit %0d", pair.address, operator_name(pair.operator_index),
                     pair.primary, pair.duplicate);
  endfunction

  function automatic bit [31:0] dup_record_of(dup_pair_t pair);
    bit [31:0] record;
    record = '0;
    record[`PG_DUP_RECORD_VALID] = 1'b1;
    record[`PG_DUP_RECORD_PC] = 10'(pair.address);
    record[`PG_DUP_RECORD_PRIMARY] = 3'(pair.primary);
    record[`PG_DUP_RECORD_DUPLICATE] = 3'(pair.duplicate);
    record[`PG_DUP_RECORD_OPERATOR] = 2'(pair.operator_index);
    return record;
  endfunction

  // the report registers of a core after its pairs; hits in the order of their compare
  task automatic dup_check_report(int core, dup_pair_t pairs[$], dup_pair_t hits[$], bit halted, string where);
    dup_report_t report;
    bit [31:0] suspect;
    bit [31:0] participants;
    bit [31:0] status;
    bit [31:0] record;
    suspect = '0;
    participants = '0;
    foreach (pairs[index])
      participants |= dup_operator_bit(pairs[index].primary, pairs[index].operator_index) |
          dup_operator_bit(pairs[index].duplicate, pairs[index].operator_index);
    foreach (hits[index])
      suspect |= dup_operator_bit(hits[index].primary, hits[index].operator_index) |
          dup_operator_bit(hits[index].duplicate, hits[index].operator_index);
    record = (hits.size() > 0) ? dup_record_of(hits[0]) : 32'h0;
    status = {30'h0, halted, hits.size() > 0};
    dup_read_report(core, report);
    check(report.pairs == 32'(pairs.size()), $sformatf("%s: DUP_PAIRS %0d, the choice rule gives %0d", where,
                                                       report.pairs, pairs.size()));
    if (DUP_CHECKER_BOUND) dup_check_prediction(core, report.pairs, where);
    check(report.mismatches == 32'(hits.size()), $sformatf("%s: DUP_MISMATCHES %0d, expected %0d", where,
                                                           report.mismatches, hits.size()));
    check(report.status == status, $sformatf("%s: DUP_STATUS 0x%0h, expected 0x%0h", where, report.status, status));
    check(report.record == record, $sformatf("%s: DUP_RECORD 0x%08h, expected 0x%08h%s", where, report.record, record,
                                             (hits.size() > 0) ? {" (", dup_pair_text(hits[0]), ")"} : ""));
    check(report.suspect == suspect, $sformatf("%s: DUP_SUSPECT 0x%08h, expected 0x%08h", where, report.suspect,
                                               suspect));
    check(report.participants == participants, $sformatf("%s: DUP_PARTICIPANTS 0x%08h, expected 0x%08h", where,
                                                         report.participants, participants));
    check(dup_events(core) == ((hits.size() > 0) ? 1 : 0),
          $sformatf("%s: %0d duplicate mismatch events, expected %0d", where, dup_events(core), hits.size() > 0));
  endtask

  // core 0's task image from the directed program
  function automatic void dup_case_image();
    pg_task_image image;
    images.delete();
    image = new(0);
    image.data_dst = 0;
    for (int index = 0; index < 8; index++) image.data.push_back(DUP_VALUES[index]);
    image.take(dup_prog);
    images.push_back(image);
    fault_sets_empty(0);
    fault_sets[0] = dup_map;
  endfunction

  task automatic dup_wait_first_issue(int core, output bit ok);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    while (observed_issues[core] == 0 && pg_tb_pkg::cycle - start < 200000) @(posedge clk);
    ok = observed_issues[core] > 0;
    check(ok, $sformatf("core %0d issued no bundle within 200000 cycles of the boot start", core));
  endtask

  // A case with the fault planted after boot and the program's test bundles run twice. After the
  // first report the host clears IRQ_STATUS bit 7 and IRQ_PENDING bit 25, and the second report,
  // with MISMATCH still set, must raise neither.
  task automatic dup_field_run(string name, dup_field_t field, int skip_register);
    dup_pair_t pairs[$];
    dup_pair_t hits[$];
    dup_pair_t none[$];
    int first_hits;
    bit ok;
    bit [31:0] value;
    longint unsigned start;
    dup_prog.finish();
    dup_case_image();
    if (skip_register >= 0) skip_regs[0][skip_register] = 1'b1;

    dup_predict(dup_prog.size() - 1, pairs);
    first_hits = 0;
    foreach (pairs[index]) begin
      if (!dup_hit(pairs[index], field)) continue;
      hits.push_back(pairs[index]);
      if (pairs[index].address < dup_spin_at) first_hits++;
    end
    if (first_hits == 0 || hits.size() == first_hits)
      $fatal(1, "dup test bug: %s does not mismatch before and after the spin", name);
    note($sformatf("case %s: %s stuck, %0d pairs, %0d mismatching, first %s", name, dup_field_text(field), pairs.size(),
                   hits.size(), dup_pair_text(hits[0])));

    dup_boot_start(BOOT_REGISTERS, DUP_ENABLE);
    run_model();
    dup_wait_first_issue(0, ok);
    if (!ok) return;
    dup_expect_mismatch(0, 1);
    dup_plant(field);

    // first report
    start = pg_tb_pkg::cycle;
    value = '0;
    while (!value[`PG_DUP_STATUS_MISMATCH] && pg_tb_pkg::cycle - start < 20000)
      reg_read(repair_reg(0, `PG_REP_DUP_STATUS), value);
    check(value[`PG_DUP_STATUS_MISMATCH], $sformatf("%s: DUP_STATUS.MISMATCH not set within 20000 cycles", name));
    if (value[`PG_DUP_STATUS_MISMATCH]) begin
      dup_check_events(1, {name, ", first report"});
      reg_write(`PG_REG_IRQ_STATUS, 32'h1 << `PG_IRQ_STATUS_DUP);
      reg_write(`PG_REG_IRQ_PENDING, 32'h1 << `PG_IRQ_SRC_DUP);
      dup_check_events(0, {name, ", after the host clear"});
      reg_read(repair_reg(0, `PG_REP_DUP_MISMATCHES), value);
      check(value == 32'(first_hits), $sformatf("%s: DUP_MISMATCHES %0d after the host clear, %0d before the spin ends",
                                                name, value, first_hits));
    end

    wait_boot_done(ok);
    if (!ok) return;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    compare_all();
    dup_check_report(0, pairs, hits, 0, name);
    dup_check_events(0, {name, ", second report with MISMATCH set"});
    dup_check_map(0, dup_map, name);
    for (int core = 1; core < NUM_CORES; core++) dup_check_report(core, none, none, 0, $sformatf("%s, core %0d", name, core));
    dup_expect_mismatch(0, 0);
  endtask

  function automatic void dup_operator_op(int operator_index, output slot_t op, output bit [31:0] result,
                                          output int rd);
    case (operator_index)
      OPS_ALU: begin
        op = enc_add(20, DUP_REG_FIRST, DUP_REG_FIRST + 1);
        result = alu_rr(FN_ADD, DUP_VALUES[0], DUP_VALUES[1]);
        rd = 20;
      end
      OPS_SHIFT: begin
        op = enc_shli(21, DUP_REG_FIRST + 2, 5);
        result = pg_model_pkg::shift(SFN_SHL, DUP_VALUES[2], 5);
        rd = 21;
      end
      default: begin
        bit [39:0] full;
        op = enc_mul(22, DUP_REG_FIRST + 2, DUP_REG_FIRST + 3, 0);
        full = product(0, DUP_VALUES[2], DUP_VALUES[3]);
        result = full[31:0];
        rd = 22;
      end
    endcase
  endfunction

  // One operation in slot 0, copied on one other unit (or on every idle unit), and the operator
  // stuck on the primary's or the duplicate's unit. A stuck primary writes a wrong result, so its
  // destination is left out of the comparison with the model.
  task automatic dup_operator_case(int operator_index, bit on_duplicate, bit every_idle);
    slot_t op;
    bit [31:0] result;
    int rd;
    int duplicate;
    dup_field_t field;
    string name;
    dup_case_begin();
    dup_operator_op(operator_index, op, result, rd);
    duplicate = dup_twin(operator_index);
    if (duplicate < 0) begin
      fail($sformatf("core 0 has no second %s", operator_name(operator_index)));
      return;
    end
    for (int pass = 0; pass < 2; pass++) begin
      int index;
      if (pass == 1) dup_spin();
      index = dup_single(0, op, every_idle ? 8'hFF : 8'(1 << duplicate));
      if (!every_idle) dup_restrict(index, duplicate, operator_index);
      dup_prog.nops(4);
    end
    field = '{FAULT_OPERATOR, on_duplicate ? duplicate : 0, operator_index, 0, 0, DUP_STUCK_MASK,
              {8'h0, ~result} & DUP_STUCK_MASK, MAC_NETS_PRODUCT};
    name = $sformatf("%s %s%s", operator_name(operator_index), on_duplicate ? "duplicate" : "primary",
                     every_idle ? ", every idle unit copies" : "");
    dup_field_run(name, field, on_duplicate ? -1 : rd);
  endtask

  // field faults on an ALU, a shifter and a MAC operator, on the primary's and the duplicate's unit
  task automatic test_dup_field_operator();
    int operators[3];
    operators = '{OPS_ALU, OPS_SHIFT, OPS_MAC};
    foreach (operators[index])
      for (int side = 0; side < 2; side++) dup_operator_case(operators[index], side, 0);
    if (NUM_UNITS > 2) dup_operator_case(OPS_ALU, 0, 1);
  endtask

  // Field faults on the duplicate's side only: its operand A or B read-port mux, or the result or
  // write-back path from the producer of the duplicate's operand A.
  task automatic dup_path_case(int kind);
    bit [31:0] sum;
    int duplicate;
    dup_field_t field;
    string name;
    dup_case_begin();
    duplicate = dup_twin(OPS_ALU);
    sum = alu_rr(FN_ADD, DUP_VALUES[0], DUP_VALUES[1]);
    for (int pass = 0; pass < 2; pass++) begin
      int index;
      if (pass == 1) dup_spin();
      index = dup_single(0, enc_add(20, DUP_REG_FIRST, DUP_REG_FIRST + 1), 8'(1 << duplicate));
      dup_restrict(index, duplicate, OPS_ALU);
      if (kind >= 2) begin
        if (kind == 3) dup_prog.nops(1);
        index = dup_single(0, enc_sub(21, 20, DUP_REG_FIRST + 2), 8'(1 << duplicate));
        dup_restrict(index, duplicate, OPS_ALU);
        dup_consumers[index] = 1'b1;
      end
      dup_prog.nops(4);
    end
    case (kind)
      0: field = '{FAULT_MUX, duplicate, `PG_OPERAND_A, 0, 0, DUP_STUCK_MASK, {8'h0, ~DUP_VALUES[0]} & DUP_STUCK_MASK, 0};
      1: field = '{FAULT_MUX, duplicate, `PG_OPERAND_B, 0, 0, DUP_STUCK_MASK, {8'h0, ~DUP_VALUES[1]} & DUP_STUCK_MASK, 0};
      2: field = '{FAULT_PATH, duplicate, `PG_OPERAND_A, 0, `PG_PATH_RESULT, DUP_STUCK_MASK, {8'h0, ~sum} & DUP_STUCK_MASK,
                   0};
      default:
        field = '{FAULT_PATH, duplicate, `PG_OPERAND_A, 0, `PG_PATH_WRITEBACK, DUP_STUCK_MASK, {8'h0, ~sum} &
                  DUP_STUCK_MASK, 0};
    endcase
    case (kind)
      0: name = "operand A mux";
      1: name = "operand B mux";
      2: name = "result path";
      default: name = "write-back path";
    endcase
    dup_field_run(name, field, -1);
  endtask

  task automatic test_dup_field_paths();
    if (NUM_UNITS < 4) begin
      fail("dup_field_paths needs a unit that is neither the primary nor a load-store unit");
      return;
    end
    for (int kind = 0; kind < 4; kind++) dup_path_case(kind);
  endtask

  // DUP_CTRL.HALT with a mismatch on the duplicate's side of an ALU or a MAC pair. The bundles after
  // the mismatching one store a trail. In the split variant the map leaves one unit with the other
  // operator class, and the trail bundles that use it issue over several cycles: at six units the
  // first one takes six issue cycles, so the halt falls inside it; at two units every trail bundle
  // takes two.
  task automatic dup_halt_case(int operator_index, bit split);
    slot_t op;
    bit [31:0] result;
    int rd;
    int duplicate;
    int split_operator;
    int bound;
    int mismatch_at;
    int trail_bundle[$];
    int trail_cycles[$];
    int trail_store[$];
    int most_after;
    int first_offset;
    int position;
    int after;
    bit [9:0] issued[$];
    dup_pair_t pairs[$];
    dup_pair_t hits[$];
    dup_field_t field;
    string name;
    bit ok;
    bit [31:0] value;
    longint unsigned start;

    dup_case_begin();
    dup_operator_op(operator_index, op, result, rd);
    duplicate = dup_twin(operator_index);
    bound = (operator_index == OPS_MAC) ? DUP_MAC_BOUND : DUP_ALU_BOUND;
    split_operator = (operator_index == OPS_MAC) ? OPS_ALU : OPS_MAC;
    name = $sformatf("halt on a %s pair%s", operator_name(operator_index), split ? ", split trail" : "");

    mismatch_at = dup_single(0, op, 8'(1 << duplicate));
    dup_restrict(mismatch_at, duplicate, operator_index);
    if (split)
      for (int unit = 1; unit < NUM_UNITS; unit++)
        if (views[0].ops[unit][split_operator] && !dup_map.operator_faulty(unit, split_operator))
          dup_map.add_operator(unit, split_operator);

    for (int entry = 0; entry < DUP_TRAIL_BUNDLES; entry++) begin
      int index;
      slot_t store;
      index = dup_prog.new_bundle();
      store = enc_stw(DUP_REG_MARKER, 0, DUP_TRAIL_AREA + 4 * entry);
      trail_bundle.push_back(index);
      if (split && NUM_UNITS == 2) begin
        dup_prog.put(index, 0, store);
        dup_prog.put(index, 1, (split_operator == OPS_MAC) ? enc_mul(22 + entry, DUP_REG_FIRST + 2, DUP_REG_FIRST + 3, 0) :
                     enc_add(22 + entry, DUP_REG_FIRST, DUP_REG_FIRST + 1));
        trail_cycles.push_back(2);
        trail_store.push_back(entry);
      end else if (split && entry == 0) begin
        for (int unit = 0; unit < NUM_UNITS; unit++)
          dup_prog.put(index, unit, (split_operator == OPS_MAC) ?
                       enc_mul(22 + unit, DUP_REG_FIRST + 2, DUP_REG_FIRST + 3, 0) :
                       enc_add(22 + unit, DUP_REG_FIRST, DUP_REG_FIRST + 1));
        trail_cycles.push_back(NUM_UNITS);
        trail_store.push_back(-1);
      end else begin
        dup_prog.put(index, NUM_UNITS - 2, store);
        trail_cycles.push_back(1);
        trail_store.push_back(entry);
      end
    end
    dup_prog.finish();
    dup_case_image();

    // bundles that may start within the bound's issue cycles after the mismatching bundle
    most_after = 0;
    first_offset = 1;
    foreach (trail_cycles[entry]) begin
      if (first_offset <= bound) most_after++;
      first_offset += trail_cycles[entry];
    end

    field = '{FAULT_OPERATOR, duplicate, operator_index, 0, 0, DUP_STUCK_MASK, {8'h0, ~result} & DUP_STUCK_MASK,
              MAC_NETS_PRODUCT};
    note($sformatf("case %s: %s stuck, mismatching bundle %0d, at most %0d bundles after it", name,
                   dup_field_text(field), mismatch_at, most_after));

    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    configure_repair();

    // the TAP keeps its state through rst_n, and a second NOP after a STATUS would report OP 4
    if (!dup_debug_open) begin
      dbg_open(ok);
      if (!ok) return;
      dup_debug_open = 1;
    end
    dup_write_ctrl(DUP_ENABLE_HALT);
    debug_boot_start();
    dup_wait_first_issue(0, ok);
    if (!ok) return;
    dup_expect_mismatch(0, 1);
    dup_plant(field);
    debug_boot_wait(ok);
    if (!ok) return;

    start = pg_tb_pkg::cycle;
    value = '0;
    while (!value[5] && pg_tb_pkg::cycle - start < 20000) reg_read(core_reg(0, `PG_CORE_STATE), value);
    check(value[5] && value[3:0] == `PG_ST_HALTED && !value[4],
          $sformatf("%s: core 0 STATE 0x%02h, expected halted within 20000 cycles", name, value));
    if (!value[5]) return;

    // the issued bundles: straight on to the mismatching one, then the trail in order
    issued = issued_pcs[0];
    position = -1;
    foreach (issued[index]) if (issued[index] == 10'(mismatch_at) && position < 0) position = index;
    if (position < 0) begin
      fail($sformatf("%s: the mismatching bundle %0d never issued", name, mismatch_at));
      return;
    end
    after = issued.size() - position - 1;
    for (int entry = 0; entry < after; entry++)
      check(entry < trail_bundle.size() && issued[position+1+entry] == 10'(trail_bundle[entry]),
            $sformatf("%s: issue %0d after the mismatching bundle is bundle %0d", name, entry + 1,
                      issued[position+1+entry]));

    // The pair is compared at the earliest in EX2, three cycles after its bundle issues, so the
    // next bundle has started. The bound counts issue cycles, and a split bundle completes.
    note($sformatf("%s: %0d bundles issued after the mismatching bundle", name, after));
    check(after >= 1 && after <= most_after, $sformatf("%s: %0d bundles issued after the mismatching bundle, expected 1 to %0d",
                                                       name, after, most_after));
    reg_read(core_reg(0, `PG_CORE_BUNDLES), value);
    check(value == 32'(issued.size()), $sformatf("%s: BUNDLES %0d, %0d bundles issued", name, value, issued.size()));
    foreach (trail_store[entry]) begin
      logic [38:0] word;
      bit [31:0] expected;
      if (trail_store[entry] < 0) continue;
      expected = (entry < after) ? DUP_VALUES[DUP_REG_MARKER - DUP_REG_FIRST] : 32'h0;
      backdoor_read(0, DUP_TRAIL_AREA + 4 * trail_store[entry], word);
      check(word[31:0] === expected, $sformatf("%s: trail word %0d is 0x%08h, expected 0x%08h", name,
                                               trail_store[entry], word[31:0], expected));
    end

    void'(sync_model(0, 0, name));
    model_halted(0);
    model.fw_core_halted[0] = 1'b1;
    dbg_check_halt(0, `PG_HALT_REQUEST, 0, name);

    dup_predict(mismatch_at + after, pairs);
    foreach (pairs[index]) if (dup_hit(pairs[index], field)) hits.push_back(pairs[index]);
    dup_check_report(0, pairs, hits, 1, name);
    dup_check_events(1, name);
    dup_check_map(0, dup_map, name);
    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    compare_dtcm(0);
    dup_expect_mismatch(0, 0);
  endtask

  task automatic test_dup_halt_bound();
    for (int mac = 0; mac < 2; mac++)
      for (int split = 0; split < 2; split++) dup_halt_case(mac ? OPS_MAC : OPS_ALU, split);
  endtask
