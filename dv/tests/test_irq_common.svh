  // Interrupt reference of the testbench. It follows the pending bits of the lines it drives
  // and of the events a test expects, checks every take against them (pending, enabled,
  // routed to the core's task, priority), and hands each take to the model, which replays
  // it at the same bundle count and checks the boundary.
  localparam int IRQ_LINE_DELAY = 4;
  localparam int IRQ_OFFER_DELAY = 3;
  // The reference stamps a pin edge with the first edge of clk that samples it and a take
  // with the edge that samples irq_take, so the bounds get two cycles of margin.
  localparam int IRQ_MARGIN = 2;
  localparam int IRQ_LINES_USED = 16;

  // handler registers, the top three of the build, and the log the handlers write
  localparam int IRQ_PTR = NUM_REGS - 1;
  localparam int IRQ_EPC = NUM_REGS - 2;
  localparam int IRQ_TAG = NUM_REGS - 3;
  localparam int IRQ_LOG_BASE = 'h3000;
  localparam int IRQ_FIRST_FREE = NUM_REGS - 3;

  // Only the interrupt tests turn the reference on, because other tests force the core's
  // interrupt ports directly.
  bit irq_reference_on = 0;
  longint unsigned irq_raised_at[IRQ_SOURCES];
  longint unsigned irq_eligible_at[IRQ_SOURCES];
  int irq_edges[IRQ_SOURCES];
  int irq_merged[IRQ_SOURCES];
  int irq_expected_events[IRQ_SOURCES];
  int irq_takes_seen[IRQ_SOURCES];
  int irq_takes_by_core[NUM_CORES][IRQ_SOURCES];
  int irq_checked[NUM_CORES];
  int irq_vbase[NUM_CORES];
  int irq_order_core[$];
  int irq_order_source[$];

  function automatic void irq_reference_clear();
    for (int source = 0; source < IRQ_SOURCES; source++) begin
      irq_raised_at[source] = 0;
      irq_eligible_at[source] = 0;
      irq_edges[source] = 0;
      irq_merged[source] = 0;
      irq_expected_events[source] = 0;
      irq_takes_seen[source] = 0;
      for (int core = 0; core < NUM_CORES; core++) irq_takes_by_core[core][source] = 0;
    end
    // takes of an earlier round stay in the monitor's queues until the next reset
    for (int core = 0; core < NUM_CORES; core++) begin
      irq_checked[core] = observed_irq_takes[core].size();
      irq_vbase[core] = DEFAULT_VBASE;
    end
    irq_order_core.delete();
    irq_order_source.delete();
    irq_in = '0;
    irq_reference_on = 1;
  endfunction

  // issues of a core sampled up to a cycle
  function automatic int irq_issues_by(int core, longint unsigned limit);
    int count;
    count = 0;
    for (int index = 0; index < observed_issue_cycles[core].size(); index++) begin
      if (observed_issue_cycles[core][index] > limit) break;
      count++;
    end
    return count;
  endfunction

  function automatic void irq_check_take(int core, irq_seen_t seen);
    int source;
    int target;
    irq_take_t take;
    source = seen.source;
    target = model.irq_target_core(source);
    irq_takes_seen[source]++;
    irq_takes_by_core[core][source]++;
    irq_order_core.push_back(core);
    irq_order_source.push_back(source);
    note($sformatf("core %0d takes source %0d after %0d bundles", core, source, seen.issues));

    // pending, once per event
    if (source < IRQ_LINES_USED) begin
      check(model.irq_pending[source] && seen.cycle > irq_raised_at[source],
            $sformatf("core %0d took line %0d, which was not pending (%0d edges, %0d takes)", core, source,
                      irq_edges[source], irq_takes_seen[source]));
    end else begin
      check(irq_expected_events[source] > 0,
            $sformatf("core %0d took event source %0d, which no test step raised or which was already taken", core,
                      source));
      if (irq_expected_events[source] > 0) irq_expected_events[source]--;
    end

    // enabled and routed to the task of this core
    check(target == core, $sformatf("core %0d took source %0d, whose route 0x%02h leads to core %0d", core, source,
                                    model.irq_route[source], target));

    // no better source had been offered long enough
    for (int other = 0; other < IRQ_LINES_USED; other++) begin
      longint unsigned offered_by;
      if (other == source || !model.irq_pending[other] || model.irq_target_core(other) != core) continue;
      offered_by = irq_eligible_at[other] + IRQ_OFFER_DELAY + IRQ_MARGIN;
      if (offered_by < seen.cycle && model.irq_before(other, source))
        fail($sformatf("core %0d took source %0d (priority %0d) at cycle %0d while line %0d (priority %0d) was offered by cycle %0d",
                       core, source, model.irq_priority(source), seen.cycle, other, model.irq_priority(other),
                       offered_by));
    end
    model.irq_take_clear(source);

    // the replay; a line must be taken at the first eligible boundary after its offer, an
    // event only at an eligible one
    take.count = seen.issues;
    take.source = source;
    if (source < IRQ_LINES_USED) begin
      take.offered_by = longint'(irq_eligible_at[source] + IRQ_OFFER_DELAY + IRQ_MARGIN);
      take.due = irq_issues_by(core, longint'(take.offered_by));
    end else begin
      take.offered_by = longint'(seen.cycle);
      take.due = seen.issues;
    end
    model.irq_schedule_take(core, take);
  endfunction

  always @(negedge clk) begin
    if (irq_reference_on && model != null) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (irq_checked[core] > observed_irq_takes[core].size()) irq_checked[core] = 0;
        while (irq_checked[core] < observed_irq_takes[core].size()) begin
          irq_check_take(core, observed_irq_takes[core][irq_checked[core]]);
          irq_checked[core]++;
        end
      end
    end
  end

  // a pulse on one line; an edge on a pending line merges with it
  task automatic irq_pulse(int line, int width = 2);
    longint unsigned edge_cycle;
    @(posedge clk);
    irq_in[line] <= 1'b1;
    edge_cycle = pg_tb_pkg::cycle + 1;
    irq_edges[line]++;
    if (model.irq_pending[line]) begin
      irq_merged[line]++;
    end else begin
      model.irq_raise(line);
      irq_raised_at[line] = edge_cycle;
      if (irq_eligible_at[line] < edge_cycle + IRQ_LINE_DELAY) irq_eligible_at[line] = edge_cycle + IRQ_LINE_DELAY;
    end
    repeat (width) @(posedge clk);
    irq_in[line] <= 1'b0;
    @(posedge clk);
  endtask

  // an event the next test step raises
  function automatic void irq_expect_event(int source);
    if (model.irq_pending[source]) fail($sformatf("test bug: event source %0d is raised while pending", source));
    irq_expected_events[source]++;
    model.irq_raise(source);
  endfunction

  // route of one source; a source that becomes eligible counts from the end of the write
  task automatic irq_route_write(int source, int task_index, bit enable, int priority_level);
    bit [31:0] value;
    bit [31:0] read_back;
    value = {24'h0, 4'(priority_level), enable, 3'(task_index)};
    if (enable) model.reg_write32(`PG_REG_IRQ_ROUTE + 4 * source, value);
    reg_write(`PG_REG_IRQ_ROUTE + 4 * source, value);
    if (!enable) model.reg_write32(`PG_REG_IRQ_ROUTE + 4 * source, value);
    if (irq_eligible_at[source] < pg_tb_pkg::cycle) irq_eligible_at[source] = pg_tb_pkg::cycle;
    reg_read(`PG_REG_IRQ_ROUTE + 4 * source, read_back);
    check(read_back == model.reg_read32(`PG_REG_IRQ_ROUTE + 4 * source),
          $sformatf("IRQ_ROUTE_%0d reads 0x%08h, model 0x%08h", source, read_back,
                    model.reg_read32(`PG_REG_IRQ_ROUTE + 4 * source)));
  endtask

  // host clear of pending bits that are not offered
  task automatic irq_host_clear(bit [31:0] mask);
    reg_write(`PG_REG_IRQ_PENDING, mask);
    model.reg_write32(`PG_REG_IRQ_PENDING, mask);
  endtask

  // IRQ_PENDING against the model, on the bits the reference follows
  task automatic irq_check_pending(bit [31:0] known, string when);
    bit [31:0] value;
    reg_read(`PG_REG_IRQ_PENDING, value);
    check((value & known) == (model.irq_pending & known),
          $sformatf("IRQ_PENDING %s: 0x%08h, model 0x%08h on bits 0x%08h", when, value & known,
                    model.irq_pending & known, known));
  endtask

  // waits until a source has been taken a number of times in all
  task automatic irq_wait_takes(int source, int total, int max_cycles, string what, output bit ok);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    while (irq_takes_seen[source] < total && pg_tb_pkg::cycle - start < max_cycles) @(posedge clk);
    @(negedge clk);
    ok = irq_takes_seen[source] >= total;
    check(ok, $sformatf("%s: source %0d taken %0d times within %0d cycles, expected %0d", what, source,
                        irq_takes_seen[source], max_cycles, total));
  endtask

  task automatic irq_wait_issues(int core, int count, int max_cycles, output bit ok);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    while (observed_issues[core] < count && pg_tb_pkg::cycle - start < max_cycles) @(posedge clk);
    ok = observed_issues[core] >= count;
    check(ok, $sformatf("core %0d issued %0d bundles within %0d cycles, expected %0d", core, observed_issues[core],
                        max_cycles, count));
  endtask

  // VBASE of every core, in the cluster before boot and in the model
  task automatic irq_set_vbase();
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_write(core_reg(core, `PG_CORE_VBASE), 32'(irq_vbase[core]));
      model.set_vbase(core, irq_vbase[core]);
    end
  endtask

  // vector of one source: log EPC and CAUSE tagged with the source, then return
  function automatic void irq_put_vector(pg_program prog, int vbase, int source);
    int vector;
    vector = vbase + 4 * (source + 1);
    void'(prog.place(vector, enc_mfsr(IRQ_EPC, SR_EPC)));
    void'(prog.place(vector, enc_mfsr(IRQ_TAG, SR_CAUSE)));
    prog.put(vector + 1, 0, enc_reti());
    void'(prog.place(vector + 1, enc_stw(IRQ_EPC, IRQ_PTR, 0)));
    void'(prog.place(vector + 2, enc_ori(IRQ_TAG, IRQ_TAG, 16 * (source + 1))));
    void'(prog.place(vector + 3, enc_stw(IRQ_TAG, IRQ_PTR, 4)));
    void'(prog.place(vector + 3, enc_addi(IRQ_PTR, IRQ_PTR, 8)));
  endfunction

  // vectors of the sources in the mask, placed after the program
  function automatic int irq_add_vectors(pg_program prog, bit [31:0] sources);
    int vbase;
    vbase = (prog.size() + 3) & ~3;
    for (int source = 0; source < IRQ_SOURCES; source++) if (sources[source]) irq_put_vector(prog, vbase, source);
    return vbase;
  endfunction

  // program start: clear state, set the log pointer
  function automatic void irq_program_start(pg_program prog);
    prog.init_state();
    prog.load_constant(IRQ_PTR, IRQ_LOG_BASE);
  endfunction

  // boot through the host, with VBASE and the routes written before the boot starts
  bit [7:0] irq_boot_routes[IRQ_SOURCES];

  task automatic irq_boot(int method);
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    configure_repair();
    irq_set_vbase();
    for (int source = 0; source < IRQ_SOURCES; source++)
      if (irq_boot_routes[source] != 0)
        irq_route_write(source, int'(irq_boot_routes[source][2:0]), irq_boot_routes[source][3],
                        int'(irq_boot_routes[source][7:4]));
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
  endtask

  // a fresh model, memory and fault plant, so that a test can run several rounds
  function automatic void irq_setup();
    setup_environment();
    u_plant.clear();
    u_mem.clear_memory();
    u_mem.clear_error_lines();
    irq_reference_clear();
    for (int source = 0; source < IRQ_SOURCES; source++) irq_boot_routes[source] = '0;
  endfunction

  // the model runs once the cluster is done, with the takes the cluster made
  function automatic void irq_run_model();
    run_model();
    model.irq_finish();
    foreach (model.irq_errors[index]) fail(model.irq_errors[index]);
    check(model.irq_errors.size() == 0, "interrupt boundaries against the model");

    // the first bundle issued after each take is the source's vector
    for (int core = 0; core < NUM_CORES; core++)
      for (int index = 0; index < observed_irq_takes[core].size(); index++) begin
        irq_seen_t seen;
        int vector;
        seen = observed_irq_takes[core][index];
        vector = (irq_vbase[core] + 4 * (seen.source + 1)) % PTCM_DEPTH;
        check(seen.vector_pc == vector, $sformatf("core %0d: first bundle after take %0d of source %0d at %0d, vector %0d",
                                                  core, index, seen.source, seen.vector_pc, vector));
      end
    for (int core = 0; core < NUM_CORES; core++)
      note($sformatf("core %0d: offered takes waited at %0d boundaries in delay slots and %0d with the mask set", core,
                     model.irq_held_by_branch[core], model.irq_held_by_mask[core]));
  endfunction

  // end of a run: every task ended, the model replayed, results compared
  task automatic irq_finish_run(bit [31:0] known_pending);
    bit ok;
    bit [7:0] mask;
    mask = '0;
    for (int task_index = 0; task_index < images.size(); task_index++) mask[task_index] = 1'b1;
    wait_tasks_ended(mask, ok);
    if (!ok) return;
    irq_check_pending(known_pending, "at the end");
    irq_run_model();
    compare_all();
  endtask
