    // Interrupt controller registers, kept in step with the cluster by the testbench: it
    // raises a source when it drives a line edge or expects an event, and clears it when a
    // core takes the source or the host writes IRQ_PENDING.
    bit [7:0] irq_route[IRQ_SOURCES];
    bit [31:0] irq_pending;

    // Takes that the cluster made, replayed at the bundle counts where it made them. The
    // replay checks each boundary against the rules of the instruction set.
    bit irq_mask[MAX_CORES];
    irq_take_t irq_schedule[MAX_CORES][$];
    int irq_taken[MAX_CORES][IRQ_SOURCES];
    bit irq_late_reported[MAX_CORES];
    string irq_errors[$];

    // boundaries at which an offered take had to wait, by reason
    int irq_held_by_branch[MAX_CORES];
    int irq_held_by_mask[MAX_CORES];

    function void irq_clear();
      irq_pending = '0;
      for (int source = 0; source < IRQ_SOURCES; source++) irq_route[source] = '0;
      for (int core = 0; core < MAX_CORES; core++) begin
        irq_mask[core] = 1'b0;
        irq_schedule[core].delete();
        irq_late_reported[core] = 1'b0;
        irq_held_by_branch[core] = 0;
        irq_held_by_mask[core] = 0;
        for (int source = 0; source < IRQ_SOURCES; source++) irq_taken[core][source] = 0;
      end
      irq_errors.delete();
    endfunction

    function void irq_raise(int source);
      irq_pending[source] = 1'b1;
    endfunction

    function void irq_take_clear(int source);
      irq_pending[source] = 1'b0;
    endfunction

    // the core that runs the source's task, or -1
    function int irq_target_core(int source);
      int task_index;
      if (!irq_route[source][IRQ_ROUTE_ENABLE]) return -1;
      task_index = int'(irq_route[source][2:0]);
      if (task_index >= num_cores) return -1;
      return remap[task_index];
    endfunction

    function int irq_priority(int source);
      return int'(irq_route[source][7:4]);
    endfunction

    // a take of source a is preferred over one of source b
    function bit irq_before(int a, int b);
      if (irq_priority(a) != irq_priority(b)) return irq_priority(a) > irq_priority(b);
      return a < b;
    endfunction

    function void irq_schedule_take(int core, irq_take_t take);
      irq_schedule[core].push_back(take);
    endfunction

    protected function void irq_error(string what);
      irq_errors.push_back(what);
      if (trace) $display("model: %s", what);
    endfunction

    // neither of the last two bundles was a taken branch and the mask is clear
    function bit irq_eligible(int core);
      return running[core] && !irq_mask[core] && branch_remaining[core].size() == 0;
    endfunction

    // called before each bundle of a running core
    protected function void irq_boundary(int core);
      irq_take_t next;
      if (irq_schedule[core].size() == 0) return;
      next = irq_schedule[core][0];
      if (next.count < bundles_executed[core]) begin
        irq_error($sformatf("core %0d: source %0d taken after %0d bundles, a count the model passed without a boundary",
                            core, next.source, next.count));
        void'(irq_schedule[core].pop_front());
        irq_late_reported[core] = 1'b0;
        return;
      end
      if (next.count == bundles_executed[core]) begin
        // the exception event comes from the bundle at pc, so it cannot be taken before it
        if (next.source == IRQ_SRC_EXCEPTION && check_bundle(core, ptcm[core][pc[core]]) != "") return;
        void'(irq_schedule[core].pop_front());
        irq_late_reported[core] = 1'b0;
        take_interrupt(core, next);
        return;
      end
      if (bundles_executed[core] >= next.due && irq_mask[core]) irq_held_by_mask[core]++;
      else if (bundles_executed[core] >= next.due && branch_remaining[core].size() != 0) irq_held_by_branch[core]++;
      if (bundles_executed[core] >= next.due && irq_eligible(core) && !irq_late_reported[core]) begin
        irq_error($sformatf({"core %0d: source %0d was offered by cycle %0d but not taken at the eligible boundary ",
                             "before bundle %0d (after %0d bundles), taken after %0d bundles"}, core, next.source,
                            next.offered_by, pc[core], bundles_executed[core], next.count));
        irq_late_reported[core] = 1'b1;
      end
    endfunction

    protected function void take_interrupt(int core, irq_take_t take);
      if (irq_mask[core])
        irq_error($sformatf("core %0d: source %0d taken before bundle %0d with the interrupt mask set", core,
                            take.source, pc[core]));
      if (branch_remaining[core].size() != 0)
        irq_error($sformatf("core %0d: source %0d taken before bundle %0d, a delay slot of a taken branch", core,
                            take.source, pc[core]));
      if (trace) $display("model: core %0d takes source %0d before bundle %0d", core, take.source, pc[core]);
      epc[core] = pc[core];
      cause[core] = (take.source == IRQ_SRC_BUS_ERROR) ? CAUSE_BUS : CAUSE_IRQ;
      irq_mask[core] = 1'b1;
      branch_target[core].delete();
      branch_remaining[core].delete();
      branch_reti[core].delete();
      irq_taken[core][take.source]++;
      pc[core] = (vbase[core] + 4 * (take.source + 1)) % PTCM_DEPTH;
    endfunction

    // takes the model never reached, because its core halted first
    function void irq_finish();
      for (int core = 0; core < num_cores; core++)
        for (int index = 0; index < irq_schedule[core].size(); index++)
          irq_error($sformatf("core %0d: source %0d taken after %0d bundles, but the model's core ended after %0d",
                              core, irq_schedule[core][index].source, irq_schedule[core][index].count,
                              bundles_executed[core]));
    endfunction
