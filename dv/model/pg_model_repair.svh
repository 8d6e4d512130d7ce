    // Boot with repair: the coordinator's decisions from the task table, the operator mixes and
    // the fault maps, and the access rights of the firewall. The test describes what goes wrong
    // during boot, the model decides who runs what.

    // state codes of a core's STATE register
    localparam int ST_STARTUP = 0;
    localparam int ST_GUARD_DECLINED = 4;
    localparam int ST_REPAIR_DONE = 5;
    localparam int ST_REPAIR_FAILED = 6;
    localparam int ST_RUNNING = 8;
    localparam int ST_IDLE = 11;

    // what the test sets up before boot_with_repair
    bit [31:0] repair_fmap_op[MAX_CORES];
    bit [31:0] repair_fmap_mux[MAX_CORES];
    bit repair_diag_blocked[MAX_CORES];
    bit repair_kat_fail[MAX_CORES];
    bit repair_master_stalls[MAX_CORES];
    int repair_load_failures[MAX_CORES];
    // the barrier stops the core while its own transfer controller loads its task
    bit repair_barrier_stop[MAX_CORES];

    // decisions
    bit plan_diag_done[MAX_CORES];
    bit plan_guard_pass[MAX_CORES];
    bit [3:0] plan_healthy[MAX_CORES];
    int plan_state[MAX_CORES];
    int plan_task_host[MAX_CORES];
    bit plan_unassigned[MAX_CORES];
    bit plan_global;
    int plan_master;
    int plan_elections;
    int plan_spares;
    bit plan_foreign[MAX_CORES];
    bit plan_moved[MAX_CORES];
    // stopped at the barrier or deposed as master: no candidate and no host any more
    bit plan_lost[MAX_CORES];
    // XFER_k STATUS reads ABORTED alone after boot, and the images of this task in the core's
    // own memories are partly written (NO_TASK when no load was cut short)
    bit plan_xfer_aborted[MAX_CORES];
    int plan_aborted_task[MAX_CORES];

    function void repair_clear();
      for (int core = 0; core < MAX_CORES; core++) begin
        repair_fmap_op[core] = '0;
        repair_fmap_mux[core] = '0;
        repair_diag_blocked[core] = 1'b0;
        repair_kat_fail[core] = 1'b0;
        repair_master_stalls[core] = 1'b0;
        repair_load_failures[core] = 0;
        repair_barrier_stop[core] = 1'b0;
      end
    endfunction

    // healthy classes of a fault map: [0] ALU, [1] SHIFT, [2] MAC, [3] MEM
    function bit [3:0] healthy_classes(int core, bit [31:0] fmap_op, bit [31:0] fmap_mux);
      bit [3:0] healthy;
      healthy = '0;
      for (int unit = 0; unit < num_units; unit++) begin
        if (fmap_mux[2*unit+:2] != 2'b00) continue;
        for (int op = 0; op < 3; op++)
          if (unit_ops[core][unit][op] && !fmap_op[3*unit+op]) healthy[op] = 1'b1;
        if (unit >= num_units - 2) healthy[3] = 1'b1;
      end
      return healthy;
    endfunction

    function bit can_host(int core, int task_index);
      bit [3:0] req;
      req = task_word[task_index][TASK_REQ][3:0];
      return plan_diag_done[core] && ((req & ~plan_healthy[core]) == 4'b0000);
    endfunction

    // a load attempt of a task's images; the test says how many attempts fail
    protected function bit repair_load(int task_index);
      if (repair_load_failures[task_index] > 0) begin
        repair_load_failures[task_index]--;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // local phase, barrier, election and global phase of the repair coordinator
    function void plan_boot_repair(int count, bit selftest);
      int candidates[$];
      int core_task_now[MAX_CORES];
      num_tasks = count;
      plan_master = -1;
      plan_elections = 0;
      plan_global = 1'b0;
      for (int core = 0; core < MAX_CORES; core++) begin
        core_task_now[core] = NO_TASK;
        plan_task_host[core] = NO_TASK;
        plan_unassigned[core] = 1'b0;
        plan_foreign[core] = 1'b0;
        plan_moved[core] = 1'b0;
        plan_state[core] = ST_STARTUP;
        plan_diag_done[core] = 1'b0;
        plan_guard_pass[core] = 1'b0;
        plan_healthy[core] = '0;
        plan_lost[core] = 1'b0;
        plan_xfer_aborted[core] = 1'b0;
        plan_aborted_task[core] = NO_TASK;
      end
      for (int task_index = 0; task_index < count; task_index++) begin
        plan_task_host[task_index] = remap[task_index];
        core_task_now[remap[task_index]] = task_index;
      end

      // local phase; without self-test the host's map stands and DIAG_DONE is set at once
      for (int core = 0; core < num_cores; core++) begin
        int task_index;
        task_index = core_task_now[core];
        plan_diag_done[core] = !(selftest && repair_diag_blocked[core]);
        plan_healthy[core] = healthy_classes(core, repair_fmap_op[core], repair_fmap_mux[core]);
        plan_guard_pass[core] = plan_diag_done[core] && !repair_kat_fail[core];
        if (!plan_diag_done[core]) plan_state[core] = ST_REPAIR_FAILED;
        else if (!plan_guard_pass[core]) plan_state[core] = ST_GUARD_DECLINED;
        else if (task_index == NO_TASK) plan_state[core] = ST_REPAIR_DONE;
        else if (!can_host(core, task_index)) plan_state[core] = ST_REPAIR_FAILED;
        else if (repair_barrier_stop[core]) begin
          plan_state[core] = ST_REPAIR_FAILED;
          plan_lost[core] = 1'b1;
          plan_xfer_aborted[core] = 1'b1;
          plan_aborted_task[core] = task_index;
        end
        else if (!repair_load(task_index)) plan_state[core] = ST_REPAIR_FAILED;
        else plan_state[core] = ST_REPAIR_DONE;
      end

      // a core without DIAG_DONE at the barrier hosts nothing
      for (int task_index = 0; task_index < count; task_index++) begin
        int core;
        core = plan_task_host[task_index];
        if (plan_state[core] == ST_GUARD_DECLINED || plan_state[core] == ST_REPAIR_FAILED) plan_global = 1'b1;
        if (!plan_diag_done[core]) core_task_now[core] = NO_TASK;
      end

      // election: guard passed, self-repair done first, lowest index first
      if (plan_global) begin
        for (int pass = 0; pass < 2; pass++)
          for (int core = 0; core < num_cores; core++)
            if (plan_guard_pass[core] && !plan_lost[core] &&
                ((plan_state[core] == ST_REPAIR_DONE) == (pass == 0)))
              candidates.push_back(core);
        plan_global_phase(count, core_task_now, candidates);
      end

      plan_spares = 0;
      for (int core = 0; core < num_cores; core++) begin
        bit hosts;
        hosts = 1'b0;
        for (int task_index = 0; task_index < count; task_index++) if (plan_task_host[task_index] == core) hosts = 1'b1;
        if (plan_diag_done[core] && !hosts) plan_spares++;
      end
    endfunction

    // the next master; returns 0 when no candidate is left
    protected function bit plan_elect(ref int candidates[$], ref int next_candidate);
      if (plan_master >= 0) plan_lost[plan_master] = 1'b1;
      plan_master = -1;
      if (next_candidate >= candidates.size()) return 1'b0;
      plan_master = candidates[next_candidate];
      next_candidate++;
      plan_elections++;
      return 1'b1;
    endfunction

    // one step of the master: the loads of the moved images, or a stall of a master that the
    // test holds. A failed step costs the master its role, and the next one redoes the step
    protected function bit plan_step(int first_task, int second_task);
      if (repair_master_stalls[plan_master]) return 1'b0;
      if (!repair_load(first_task)) return 1'b0;
      if (second_task != NO_TASK && !repair_load(second_task)) return 1'b0;
      return 1'b1;
    endfunction

    // foreign repair, then task rebinding to a spare core or a swap partner, in task order
    protected function void plan_global_phase(int count, ref int core_task_now[MAX_CORES], ref int candidates[$]);
      int next_candidate;
      bit have_master;
      next_candidate = 0;
      have_master = plan_elect(candidates, next_candidate);

      for (int task_index = 0; task_index < count; task_index++) begin
        int core;
        core = plan_task_host[task_index];
        if (plan_state[core] != ST_GUARD_DECLINED) continue;
        if (!can_host(core, task_index)) begin
          plan_state[core] = ST_REPAIR_FAILED;
          continue;
        end
        while (have_master && !plan_step(task_index, NO_TASK)) have_master = plan_elect(candidates, next_candidate);
        if (!have_master) begin
          plan_unassigned[task_index] = 1'b1;
          plan_task_host[task_index] = NO_TASK;
          continue;
        end
        plan_foreign[task_index] = 1'b1;
        plan_state[core] = ST_REPAIR_DONE;
      end

      for (int task_index = 0; task_index < count; task_index++) begin
        int failed;
        int host;
        int partner;
        int other;
        failed = plan_task_host[task_index];
        if (failed == NO_TASK || plan_state[failed] != ST_REPAIR_FAILED) continue;
        host = -1;
        partner = -1;
        other = NO_TASK;
        for (int core = 0; core < num_cores && host < 0; core++)
          if (core_task_now[core] == NO_TASK && core != failed && plan_state[core] != ST_REPAIR_FAILED &&
              !plan_lost[core] && can_host(core, task_index)) host = core;
        if (host < 0 && !plan_lost[failed])
          for (int core = 0; core < num_cores && partner < 0; core++) begin
            if (core == failed || core_task_now[core] == NO_TASK || plan_state[core] != ST_REPAIR_DONE ||
                plan_lost[core]) continue;
            if (can_host(failed, core_task_now[core]) && can_host(core, task_index)) begin
              partner = core;
              other = core_task_now[core];
            end
          end
        core_task_now[failed] = NO_TASK;
        if (host < 0 && partner < 0) begin
          plan_unassigned[task_index] = 1'b1;
          plan_task_host[task_index] = NO_TASK;
          continue;
        end
        while (have_master && !plan_step(task_index, other)) have_master = plan_elect(candidates, next_candidate);
        if (!have_master) begin
          // a swap left unfinished may have overwritten the partner's image
          plan_unassigned[task_index] = 1'b1;
          plan_task_host[task_index] = NO_TASK;
          if (partner >= 0) begin
            plan_unassigned[other] = 1'b1;
            plan_task_host[other] = NO_TASK;
            core_task_now[partner] = NO_TASK;
          end
          continue;
        end
        if (host >= 0) begin
          core_task_now[host] = task_index;
          plan_task_host[task_index] = host;
          plan_moved[task_index] = 1'b1;
          plan_state[host] = ST_REPAIR_DONE;
        end else begin
          core_task_now[partner] = task_index;
          core_task_now[failed] = other;
          plan_task_host[task_index] = partner;
          plan_task_host[other] = failed;
          plan_moved[task_index] = 1'b1;
          plan_moved[other] = 1'b1;
          plan_state[failed] = ST_REPAIR_DONE;
        end
      end
    endfunction

    // release by the plan: the remap table follows the moves, and every assigned task starts
    // on its host with its images, loaded as the last successful load left them
    function void boot_with_repair(int count, bit selftest);
      int saved_error_line[bit [31:0]];
      plan_boot_repair(count, selftest);
      saved_error_line = ext_error_line;
      ext_error_line.delete();
      for (int task_index = 0; task_index < count; task_index++) begin
        int host;
        host = plan_task_host[task_index];
        if (host == NO_TASK) begin
          boot_error = 1'b1;
          continue;
        end
        remap[task_index] = host;
        core_task[host] = task_index;
        task_core[task_index] = host;
        void'(load_task(task_index, host));
        task_released[task_index] = 1'b1;
        start_core(host, int'(task_word[task_index][TASK_ENTRY] % PTCM_DEPTH));
      end
      ext_error_line = saved_error_line;
      for (int core = 0; core < num_cores; core++) if (!running[core]) halted[core] = 1'b1;
      boot_done = 1'b1;
    endfunction

    // boot from a task table in memory, with the repair decisions
    function void boot_from_table_with_repair(bit [31:0] table_addr, bit selftest);
      bit [31:0] header;
      bit [31:0] word;
      bit unknown;
      int count;
      boot_table = table_addr;
      if (cluster_read32(-1, table_addr, header, unknown) != RESP_OKAY) begin
        boot_error = 1'b1;
        return;
      end
      count = int'(header[3:0]);
      if (count > num_cores) begin
        boot_error = 1'b1;
        return;
      end
      for (int task_index = 0; task_index < count; task_index++)
        for (int index = 0; index < 8; index++) begin
          if (cluster_read32(-1, table_addr + 32'(16 + 32 * task_index + 4 * index), word, unknown) != RESP_OKAY) begin
            boot_error = 1'b1;
            return;
          end
          task_word[task_index][index] = word;
        end
      boot_with_repair(count, selftest);
    endfunction

    function string plan_summary();
      string text;
      text = $sformatf("master %0d after %0d elections, %0d spares;", plan_master, plan_elections, plan_spares);
      for (int task_index = 0; task_index < num_tasks; task_index++)
        text = {text, $sformatf(" task %0d %s", task_index,
                                plan_unassigned[task_index] ? "unassigned" : $sformatf("on core %0d%s%s",
                                plan_task_host[task_index], plan_moved[task_index] ? " (moved)" : "",
                                plan_foreign[task_index] ? " (foreign repair)" : ""))};
      return text;
    endfunction

    // Access rights of the region firewall. Initiator kinds: a core's load-store port, a core's
    // repair port, the host and the debug module. Returns 1 when the write is taken.
    localparam int FW_LSU = 0;
    localparam int FW_REPAIR = 1;
    localparam int FW_HOST = 2;
    localparam int FW_DEBUG = 3;

    bit fw_boot_running;
    bit fw_core_halted[MAX_CORES];
    bit fw_core_reported[MAX_CORES];
    bit fw_own_privilege[MAX_CORES];
    bit fw_master_privilege[MAX_CORES];
    bit fw_global_phase;

    // the last refused write and the count, as FW_ADDR and FW_INFO log them
    bit [31:0] fw_last_addr;
    int fw_last_initiator;
    int fw_refusals;

    function void firewall_refuse(int axi_id, bit [31:0] addr);
      fw_last_addr = addr;
      fw_last_initiator = axi_id;
      if (fw_refusals < 255) fw_refusals++;
    endfunction

    function void firewall_reset();
      fw_last_addr = '0;
      fw_last_initiator = 0;
      fw_refusals = 0;
      fw_boot_running = 1'b0;
      fw_global_phase = 1'b0;
      for (int core = 0; core < MAX_CORES; core++) begin
        fw_core_halted[core] = 1'b1;
        fw_core_reported[core] = 1'b0;
        fw_own_privilege[core] = 1'b0;
        fw_master_privilege[core] = 1'b0;
      end
    endfunction

    // rules of the rights table for one register word. Registers of cores and tasks that the
    // build does not have count as unused offsets.
    localparam int RIGHTS_OPEN = 0;
    localparam int RIGHTS_ANY_TIME = 1;
    localparam int RIGHTS_NO_BOOT = 2;
    localparam int RIGHTS_NO_BOOT_HALTED = 3;
    localparam int RIGHTS_FMAP = 4;
    localparam int RIGHTS_KEY = 5;

    localparam int REPAIR_BASE = int'(`PG_REG_REPAIR_BASE);
    localparam int REPAIR_STRIDE = int'(`PG_REG_REPAIR_STRIDE);
    localparam int FMAP_BYTES = int'(`PG_REP_FMAP_PATH) + 4 * MAX_UNITS;
    localparam int FMAP_BURST_BYTES = 'h30;

    // the rule of a register word; core_of is the core whose halt or repair port the rule names
    function int register_rule(int offset, output int core_of);
      int word;
      core_of = -1;
      offset = offset & 'hFFFC;

      // cluster registers
      case (offset)
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_WIN_BASE, int'(`PG_REG_FW_INFO), REG_IRQ_PENDING:
          return RIGHTS_ANY_TIME;
        REG_BOOT_TABLE, REG_NUM_TASKS, int'(`PG_REG_REPAIR_CFG), int'(`PG_REG_BARRIER_LIMIT),
            int'(`PG_REG_WATCHDOG_LIMIT):
          return RIGHTS_NO_BOOT;
        default: ;
      endcase
      if (offset >= REG_IRQ_ROUTE && offset < REG_IRQ_ROUTE + 4 * IRQ_SOURCES) return RIGHTS_ANY_TIME;

      // task entries and remap table
      if (offset >= REG_TASK_BASE && offset < REG_TASK_BASE + REG_TASK_STRIDE * num_cores) return RIGHTS_NO_BOOT;
      if (offset >= REG_REMAP_BASE && offset < REG_REMAP_BASE + 4 * num_cores) return RIGHTS_NO_BOOT;

      // per-core blocks
      if (offset >= REG_CORE_BASE && offset < REG_CORE_BASE + REG_CORE_STRIDE * num_cores) begin
        word = (offset - REG_CORE_BASE) % REG_CORE_STRIDE;
        if (word == int'(`PG_CORE_CTRL) || word == CREG_ENTRY) return RIGHTS_NO_BOOT;
        if (word == CREG_VBASE || word == int'(`PG_CORE_ECC_STATUS)) return RIGHTS_ANY_TIME;
        return RIGHTS_OPEN;
      end
      if (offset >= REG_XFER_BASE && offset < REG_XFER_BASE + REG_XFER_STRIDE * num_cores) begin
        word = (offset - REG_XFER_BASE) % REG_XFER_STRIDE;
        if (word == int'(`PG_XFER_DESC) || word == int'(`PG_XFER_CTRL)) return RIGHTS_NO_BOOT;
        return RIGHTS_OPEN;
      end
      if (offset >= REPAIR_BASE && offset < REPAIR_BASE + REPAIR_STRIDE * num_cores) begin
        core_of = (offset - REPAIR_BASE) / REPAIR_STRIDE;
        word = (offset - REPAIR_BASE) % REPAIR_STRIDE;
        if (word < FMAP_BYTES) return RIGHTS_FMAP;
        case (word)
          int'(`PG_REP_ROUTER), int'(`PG_REP_REPAIR_CTRL), int'(`PG_REP_REBIND_LEN): return RIGHTS_NO_BOOT_HALTED;
          int'(`PG_REP_KEY): return RIGHTS_KEY;
          int'(`PG_REP_DUP_CTRL), int'(`PG_REP_DUP_STATUS): return RIGHTS_ANY_TIME;
          default: return RIGHTS_OPEN;
        endcase
      end

      // RO registers and unused offsets
      return RIGHTS_OPEN;
    endfunction

    function bit write_allowed(int kind, int initiator_core, bit [31:0] addr);
      bit privileged_host;
      int target;
      privileged_host = (kind == FW_HOST || kind == FW_DEBUG);

      // data TCMs: the own alias, core windows and task windows
      if (addr < DTCM_BYTES || (addr >= ADDR_DTCM_BASE && addr < ADDR_PTCM_BASE)) begin
        bit [31:0] offset;
        offset = addr & 32'h0000_FFFF;
        if (addr < DTCM_BYTES) target = initiator_core;
        else target = dtcm_window_core(addr);
        if (offset < DEFECT_BASE) return 1'b1;
        if (privileged_host) return 1'b1;
        return target == initiator_core;
      end

      // program TCMs and their fallback marks
      if (addr >= ADDR_PTCM_BASE && addr < ADDR_CSR_BASE) begin
        target = int'((addr - ADDR_PTCM_BASE) >> WINDOW_SHIFT);
        if (privileged_host) return !fw_boot_running && fw_core_halted[target];
        if (kind == FW_REPAIR)
          return (initiator_core == target && fw_own_privilege[target]) ||
                 (fw_global_phase && fw_master_privilege[initiator_core]);
        return 1'b0;
      end

      // register block: the load-store ports write nothing there, and every other initiator
      // may write RO registers and unused offsets
      if (addr >= ADDR_CSR_BASE && addr < ADDR_CSR_BASE + CSR_BYTES) begin
        int rule;
        int core_of;
        if (kind == FW_LSU) return 1'b0;
        rule = register_rule(int'(addr[15:0]), core_of);
        if (rule == RIGHTS_OPEN) return 1'b1;
        if (kind == FW_REPAIR) begin
          if (rule == RIGHTS_KEY) return initiator_core == core_of;
          if (rule == RIGHTS_FMAP) return initiator_core == core_of && fw_boot_running && !fw_core_reported[core_of];
          return 1'b0;
        end
        case (rule)
          RIGHTS_NO_BOOT: return !fw_boot_running;
          RIGHTS_NO_BOOT_HALTED, RIGHTS_FMAP: return !fw_boot_running && fw_core_halted[core_of];
          RIGHTS_KEY: return 1'b0;
          default: return 1'b1;
        endcase
      end

      // external memory and undecoded addresses, whose answer is the decoder's
      return 1'b1;
    endfunction

    // a write burst of 16-byte beats from addr, judged as a whole on its first beat. A register
    // burst of more than one beat is taken only inside one core's fault-map words, under the
    // FMAP rule, and a single register beat only when every word with a set strobe is taken.
    function bit write_burst_allowed(int kind, int initiator_core, bit [31:0] addr, bit [15:0] strobes[$]);
      bit [31:0] line;
      line = addr & ~32'hF;
      if (line >= ADDR_CSR_BASE && line < ADDR_CSR_BASE + CSR_BYTES) begin
        if (kind == FW_LSU) return 1'b0;
        if (strobes.size() > 1) begin
          int offset;
          int core_of;
          offset = int'(line[15:0]);
          if (register_rule(offset, core_of) != RIGHTS_FMAP) return 1'b0;
          if (offset - (REPAIR_BASE + REPAIR_STRIDE * core_of) + 16 * strobes.size() > FMAP_BURST_BYTES) return 1'b0;
          return write_allowed(kind, initiator_core, line);
        end
        for (int word = 0; word < 4; word++)
          if (strobes[0][4*word+:4] != 4'h0 && !write_allowed(kind, initiator_core, line + 32'(4 * word))) return 1'b0;
        return 1'b1;
      end
      foreach (strobes[beat]) if (!write_allowed(kind, initiator_core, line + 32'(16 * beat))) return 1'b0;
      return 1'b1;
    endfunction
