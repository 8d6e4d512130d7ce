    // Debug view of the cores, beside the interrupt mask of the interrupt model. Where a core
    // halts is not decided here: the testbench steps the model over the bundles the core issued
    // and checks the boundary against the debug rules.

    bit [31:0] breakpoint[MAX_CORES][`PG_NUM_BREAKPOINTS];
    bit fallback_mark[MAX_CORES][PTCM_DEPTH];
    bit fallback_mark_known[MAX_CORES][PTCM_DEPTH];

    localparam int DEBUG_AXI_ID = 17;
    localparam bit [31:0] BREAKPOINT_FIELDS = 32'h8000_03FF;

    // rst_n clears the breakpoints
    function void debug_reset();
      for (int core = 0; core < MAX_CORES; core++)
        for (int index = 0; index < `PG_NUM_BREAKPOINTS; index++) breakpoint[core][index] = '0;
    endfunction

    function void debug_bp_write(int core, int index, bit [31:0] data);
      breakpoint[core][index] = data & BREAKPOINT_FIELDS;
    endfunction

    // lowest enabled breakpoint on the address, or -1
    function int debug_bp_match(int core, int address);
      for (int index = 0; index < `PG_NUM_BREAKPOINTS; index++)
        if (breakpoint[core][index][`PG_DBG_BP_ENABLE] && int'(breakpoint[core][index][9:0]) == address)
          return index;
      return -1;
    endfunction

    // delay slots still to issue for the taken branches owed
    function int branches_owed(int core);
      int owed;
      owed = 0;
      for (int index = 0; index < branch_remaining[core].size(); index++)
        if (branch_remaining[core][index] > owed) owed = branch_remaining[core][index];
      return owed;
    endfunction

    // a halt at a boundary keeps PC, loops and the branches owed
    function void debug_halt(int core);
      running[core] = 1'b0;
      halted[core] = 1'b1;
    endfunction

    function void debug_resume(int core);
      running[core] = 1'b1;
      halted[core] = 1'b0;
    endfunction

    // START at ENTRY: no branch owed and the mask clear, loops, EPC and CAUSE kept
    function void debug_start(int core);
      start_core(core, entry[core]);
    endfunction

    function bit debug_index_valid(int space, int index);
      case (space)
        int'(`PG_DBG_SPACE_GPR): return index < num_regs;
        int'(`PG_DBG_SPACE_PRED): return index < 8;
        int'(`PG_DBG_SPACE_ACC_LO), int'(`PG_DBG_SPACE_ACC_HI): return index < 4;
        int'(`PG_DBG_SPACE_CTRL): return index <= int'(`PG_DBG_CTRL_BRANCHES);
        default: return 1'b0;
      endcase
    endfunction

    // returns 0 for an index outside the space; known is cleared for a value the model does not hold
    function bit debug_reg_read(int core, int space, int index, output bit [31:0] value, output bit known);
      value = '0;
      known = 1'b1;
      if (!debug_index_valid(space, index)) return 1'b0;
      case (space)
        int'(`PG_DBG_SPACE_GPR): begin
          value = gpr[core][index];
          known = !gpr_unknown[core][index];
        end
        int'(`PG_DBG_SPACE_PRED): begin
          value = 32'(pred(core, index));
          known = (index == 0) || !predicate_unknown[core][index];
        end
        int'(`PG_DBG_SPACE_ACC_LO): begin
          value = acc[core][index][31:0];
          known = !acc_unknown[core][index];
        end
        int'(`PG_DBG_SPACE_ACC_HI): begin
          value = 32'(acc[core][index][39:32]);
          known = !acc_unknown[core][index];
        end
        default:
          case (index)
            int'(`PG_DBG_CTRL_PC): value = 32'(pc[core]);
            int'(`PG_DBG_CTRL_LOOP_ON): value = {30'h0, loop_active[core][1], loop_active[core][0]};
            int'(`PG_DBG_CTRL_L0_START): value = 32'(loop_start[core][0]);
            int'(`PG_DBG_CTRL_L0_END): value = 32'(loop_end[core][0]);
            int'(`PG_DBG_CTRL_L0_COUNT): value = 32'(loop_count[core][0] & 'hFFFF);
            int'(`PG_DBG_CTRL_L1_START): value = 32'(loop_start[core][1]);
            int'(`PG_DBG_CTRL_L1_END): value = 32'(loop_end[core][1]);
            int'(`PG_DBG_CTRL_L1_COUNT): value = 32'(loop_count[core][1] & 'hFFFF);
            int'(`PG_DBG_CTRL_EPC): value = 32'(epc[core]);
            int'(`PG_DBG_CTRL_CAUSE): value = 32'(cause[core]);
            int'(`PG_DBG_CTRL_IMASK): value = 32'(irq_mask[core]);
            default: value = 32'(branches_owed(core));
          endcase
      endcase
      return 1'b1;
    endfunction

    // returns 0 for an index outside the space, which changes nothing
    function bit debug_reg_write(int core, int space, int index, bit [31:0] value);
      if (!debug_index_valid(space, index)) return 1'b0;
      case (space)
        int'(`PG_DBG_SPACE_GPR): begin
          gpr[core][index] = value;
          gpr_unknown[core][index] = 1'b0;
        end
        int'(`PG_DBG_SPACE_PRED):
          if (index != 0) begin
            predicate[core][index] = value[0];
            predicate_unknown[core][index] = 1'b0;
          end
        int'(`PG_DBG_SPACE_ACC_LO): acc[core][index][31:0] = value;
        int'(`PG_DBG_SPACE_ACC_HI): acc[core][index][39:32] = value[7:0];
        default:
          case (index)
            int'(`PG_DBG_CTRL_PC): begin
              pc[core] = int'(value[9:0]);
              branch_target[core].delete();
              branch_remaining[core].delete();
              branch_reti[core].delete();
            end
            int'(`PG_DBG_CTRL_LOOP_ON): begin
              loop_active[core][0] = value[0];
              loop_active[core][1] = value[1];
            end
            int'(`PG_DBG_CTRL_L0_START): loop_start[core][0] = int'(value[9:0]);
            int'(`PG_DBG_CTRL_L0_END): loop_end[core][0] = int'(value[9:0]);
            int'(`PG_DBG_CTRL_L0_COUNT): loop_count[core][0] = int'(value[15:0]);
            int'(`PG_DBG_CTRL_L1_START): loop_start[core][1] = int'(value[9:0]);
            int'(`PG_DBG_CTRL_L1_END): loop_end[core][1] = int'(value[9:0]);
            int'(`PG_DBG_CTRL_L1_COUNT): loop_count[core][1] = int'(value[15:0]);
            int'(`PG_DBG_CTRL_EPC): epc[core] = int'(value[9:0]);
            int'(`PG_DBG_CTRL_CAUSE): cause[core] = int'(value[3:0]);
            int'(`PG_DBG_CTRL_IMASK): irq_mask[core] = value[0];
            default: ;
          endcase
      endcase
      return 1'b1;
    endfunction

    protected function bit mark_window(bit [31:0] addr, output int core, output int bundle);
      bit [31:0] offset;
      core = -1;
      bundle = 0;
      if (addr < ADDR_PTCM_BASE || addr >= ADDR_CSR_BASE) return 1'b0;
      offset = addr & 32'h000F_FFFF;
      if (offset < `PG_MARK_OFFSET || offset >= `PG_MARK_OFFSET + 32'(4 * PTCM_DEPTH)) return 1'b0;
      core = int'((addr - ADDR_PTCM_BASE) >> WINDOW_SHIFT);
      bundle = int'((offset - `PG_MARK_OFFSET) >> 2);
      return core < num_cores;
    endfunction

    // one-word read of the debug initiator; known is cleared where the model does not hold the value
    function int debug_mem_read(bit [31:0] addr, output bit [31:0] data, output bit known);
      int core;
      int bundle;
      bit unknown;
      int resp;
      addr[1:0] = 2'b00;
      known = 1'b1;
      if (mark_window(addr, core, bundle)) begin
        data = 32'(fallback_mark[core][bundle]);
        known = fallback_mark_known[core][bundle];
        return RESP_OKAY;
      end
      resp = cluster_read32(-1, addr, data, unknown);
      known = !unknown;
      return resp;
    endfunction

    // one-word write of the debug initiator with the host's rights; a refusal is logged as
    // initiator 17 and answers DECERR
    function int debug_mem_write(bit [31:0] addr, bit [31:0] data);
      int core;
      int bundle;
      addr[1:0] = 2'b00;
      if (!write_allowed(FW_DEBUG, -1, addr)) begin
        firewall_refuse(DEBUG_AXI_ID, addr);
        return RESP_DECERR;
      end
      if (mark_window(addr, core, bundle)) begin
        fallback_mark[core][bundle] = data[0];
        fallback_mark_known[core][bundle] = 1'b1;
        return RESP_OKAY;
      end
      return cluster_write(-1, DEBUG_AXI_ID, addr, data, 4'hF);
    endfunction
