  // Boot self-test and diagnosis. Each core takes at most one stuck bit per boot, the map that
  // diagnosis writes must hold exactly the bits of repair's Diagnosis section, and the defect
  // record must match it. The tasks need only ALU and memory, so every core keeps its task.

  typedef struct {
    int unit;
    int operator_index;
  } selftest_case_t;

  // operators of one core's mix
  function automatic void selftest_operator_cases(int core, ref selftest_case_t cases[$]);
    cases.delete();
    for (int unit = 0; unit < NUM_UNITS; unit++)
      for (int operator_index = 0; operator_index < 3; operator_index++)
        if (views[core].ops[unit][operator_index]) cases.push_back('{unit, operator_index});
  endfunction

  // cores with one mix share that mix's operators between them
  function automatic int selftest_share(int core, output int position);
    int count;
    count = 0;
    position = 0;
    for (int other = 0; other < NUM_CORES; other++) begin
      bit same;
      same = 1'b1;
      for (int unit = 0; unit < NUM_UNITS; unit++) if (views[other].ops[unit] != views[core].ops[unit]) same = 1'b0;
      if (same) begin
        if (other < core) position++;
        count++;
      end
    end
    return count;
  endfunction

  task automatic selftest_boot_and_check();
    bit ok;
    repair_boot(CFG_SELFTEST | CFG_REBIND);
    repair_wait_done(ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) check_diagnosis(core);
    repair_check_release();
    repair_compare();
  endtask

  task automatic test_selftest_operator();
    int rounds;
    rounds = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      selftest_case_t cases[$];
      int position;
      int sharing;
      selftest_operator_cases(core, cases);
      sharing = selftest_share(core, position);
      if ((cases.size() + sharing - 1) / sharing > rounds) rounds = (cases.size() + sharing - 1) / sharing;
    end
    for (int round = 0; round < rounds; round++) begin
      repair_setup();
      repair_tasks(NUM_CORES, 8'h00);
      for (int core = 0; core < NUM_CORES; core++) begin
        selftest_case_t cases[$];
        int position;
        int sharing;
        int index;
        selftest_operator_cases(core, cases);
        sharing = selftest_share(core, position);
        index = round * sharing + position;
        if (index < cases.size()) plant_operator(core, cases[index].unit, cases[index].operator_index);
      end
      selftest_boot_and_check();
    end
  endtask

  // a sample of muxes and forwarding paths: a mux per core, then a path per core
  task automatic test_selftest_mux_path();
    for (int round = 0; round < 2; round++) begin
      repair_setup();
      repair_tasks(NUM_CORES, 8'h00);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (round == 0) plant_mux(core, (core + 1) % NUM_UNITS, core % 2);
        else plant_path(core, core % NUM_UNITS, (core + 1) % 2, (core + 1) % NUM_UNITS, core % 2);
      end
      selftest_boot_and_check();
    end
  endtask

  // fault-free: an empty map and a valid record on every core
  task automatic test_selftest_clean();
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    selftest_boot_and_check();
  endtask

`ifdef PG_TOPOFF_FAULT
  // A gate-level fault that only a top-off pattern finds (make selftest-topoff-boot): the
  // synthesized shifter with one net held, pg_shifter_faulty, runs beside core 0's unit 0 shifter on
  // the same inputs and drives that unit's shifter outputs. Diagnosis must mark exactly that shifter.
  wire [31:0] topoff_fault_result;
  wire topoff_fault_saturated;

  pg_shifter_faulty u_topoff_fault (
      .op(dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.g_shifter.u_shifter.op),
      .fn(dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.g_shifter.u_shifter.fn),
      .shamt(dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.g_shifter.u_shifter.shamt),
      .operand_a(dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.g_shifter.u_shifter.operand_a),
      .register_amount(dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.g_shifter.u_shifter.register_amount),
      .result(topoff_fault_result),
      .saturated(topoff_fault_saturated)
  );

  task automatic test_selftest_topoff();
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    force dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.shift_result = topoff_fault_result;
    force dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.shift_saturated = topoff_fault_saturated;
    expect_fmap_op[0][`PG_OPERATOR_SHIFT] = 1'b1;
    planted[0] = " unit 0 shifter netlist with a net held that only top-off patterns find";
    selftest_boot_and_check();
    release dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.shift_result;
    release dut.g_core[0].u_core.u_exec.g_unit[0].u_unit.shift_saturated;
  endtask
`endif
