`include "pg_defs.vh"

package pg_model_pkg;

  import pg_isa_pkg::*;

  typedef struct {
    bit [31:0] addr;
    bit [127:0] data;
    bit [15:0] strb;
  } axi_write_t;

  typedef struct {
    int index;
    bit [39:0] value;
    bit unknown;
  } model_write_t;

  typedef struct {
    bit [31:0] addr;
    int size;
    bit [31:0] data;
  } model_store_t;

  // one interrupt take seen at the cluster: the bundles its core had issued before it, and
  // the count from which the core had to take it at its next eligible boundary
  typedef struct {
    int count;
    int source;
    int due;
    longint offered_by;
  } irq_take_t;

  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // value returned by MFSR for the cycle counter and by register block reads that
  // are not modelled. Every such value is marked unknown and must not be compared.
  localparam bit [31:0] UNKNOWN_VALUE = 32'h5A5A_5A5A;

  // cluster map
  localparam bit [31:0] ADDR_DTCM_BASE = `PG_ADDR_DTCM_BASE;
  localparam bit [31:0] ADDR_TASK_BASE = `PG_ADDR_TASK_BASE;
  localparam bit [31:0] ADDR_PTCM_BASE = `PG_ADDR_PTCM_BASE;
  localparam bit [31:0] ADDR_CSR_BASE = `PG_ADDR_CSR_BASE;
  localparam bit [31:0] ADDR_EXT_BASE = `PG_ADDR_EXT_BASE;
  localparam bit [31:0] CSR_BYTES = `PG_CSR_BYTES;
  localparam int WINDOW_SHIFT = int'(`PG_WINDOW_SHIFT);

  // register block
  localparam bit [31:0] ID_VALUE = `PG_ID_VALUE;
  localparam int REG_ID = int'(`PG_REG_ID);
  localparam int REG_CONFIG = int'(`PG_REG_CONFIG);
  localparam int REG_CTRL = int'(`PG_REG_CTRL);
  localparam int REG_STATUS = int'(`PG_REG_STATUS);
  localparam int REG_IRQ_STATUS = int'(`PG_REG_IRQ_STATUS);
  localparam int REG_IRQ_ENABLE = int'(`PG_REG_IRQ_ENABLE);
  localparam int REG_BOOT_TABLE = int'(`PG_REG_BOOT_TABLE);
  localparam int REG_NUM_TASKS = int'(`PG_REG_NUM_TASKS);
  localparam int REG_WIN_BASE = int'(`PG_REG_WIN_BASE);
  localparam int REG_BOOT_CYCLES = int'(`PG_REG_BOOT_CYCLES);
  localparam int REG_UNIT_OPS = int'(`PG_REG_UNIT_OPS);
  localparam int REG_TASK_BASE = int'(`PG_REG_TASK_BASE);
  localparam int REG_TASK_STRIDE = int'(`PG_REG_TASK_STRIDE);
  localparam int REG_REMAP_BASE = int'(`PG_REG_REMAP_BASE);
  localparam int REG_CORE_BASE = int'(`PG_REG_CORE_BASE);
  localparam int REG_CORE_STRIDE = int'(`PG_REG_CORE_STRIDE);
  localparam int REG_XFER_BASE = int'(`PG_REG_XFER_BASE);
  localparam int REG_XFER_STRIDE = int'(`PG_REG_XFER_STRIDE);
  localparam int REG_IRQ_ROUTE = int'(`PG_REG_IRQ_ROUTE);
  localparam int REG_IRQ_PENDING = int'(`PG_REG_IRQ_PENDING);

  // interrupt sources
  localparam int IRQ_SOURCES = `PG_IRQ_SOURCES;
  localparam int IRQ_ROUTE_ENABLE = 3;
  localparam int IRQ_SRC_EXCEPTION = int'(`PG_IRQ_SRC_EXCEPTION);
  localparam int IRQ_SRC_BUS_ERROR = int'(`PG_IRQ_SRC_BUS_ERROR);
  localparam int CAUSE_BUS = int'(`PG_CAUSE_BUS);
  localparam int CAUSE_IRQ = int'(`PG_CAUSE_IRQ);

  // per-core registers
  localparam int CREG_STATE = int'(`PG_CORE_STATE);
  localparam int CREG_ENTRY = int'(`PG_CORE_ENTRY);
  localparam int CREG_VBASE = int'(`PG_CORE_VBASE);
  localparam int CREG_EPC = int'(`PG_CORE_EPC);
  localparam int CREG_CAUSE = int'(`PG_CORE_CAUSE);
  localparam int CREG_CYCLES = int'(`PG_CORE_CYCLES);
  localparam int CREG_BUNDLES = int'(`PG_CORE_BUNDLES);

  // task entry words
  localparam int TASK_PROG_ADDR = int'(`PG_TASK_PROG_ADDR);
  localparam int TASK_PROG_LEN = int'(`PG_TASK_PROG_LEN);
  localparam int TASK_DATA_ADDR = int'(`PG_TASK_DATA_ADDR);
  localparam int TASK_DATA_LEN = int'(`PG_TASK_DATA_LEN);
  localparam int TASK_DATA_DST = int'(`PG_TASK_DATA_DST);
  localparam int TASK_ENTRY = int'(`PG_TASK_ENTRY);
  localparam int TASK_REQ = int'(`PG_TASK_REQ);
  localparam int TASK_FLAGS = int'(`PG_TASK_FLAGS);

  localparam int DEFAULT_VBASE = 'h3C0;
  localparam int DEFECT_BASE = int'(`PG_DEFECT_BASE);
  localparam int NO_TASK = -1;

  // operation semantics
  function automatic bit [31:0] alu_rr(int fn, bit [31:0] a, bit [31:0] b);
    case (fn)
      FN_ADD: return a + b;
      FN_SUB: return a - b;
      FN_AND: return a & b;
      FN_OR: return a | b;
      FN_XOR: return a ^ b;
      FN_ANDN: return a & ~b;
      FN_MIN: return ($signed(a) < $signed(b)) ? a : b;
      FN_MAX: return ($signed(a) > $signed(b)) ? a : b;
      FN_MINU: return (a < b) ? a : b;
      FN_MAXU: return (a > b) ? a : b;
      FN_MOV: return a;
      default: return '0;
    endcase
  endfunction

  function automatic bit compare(int cond, bit [31:0] a, bit [31:0] b);
    case (cond)
      COND_EQ: return a == b;
      COND_NE: return a != b;
      COND_LT: return $signed(a) < $signed(b);
      COND_GE: return $signed(a) >= $signed(b);
      COND_LTU: return a < b;
      COND_GEU: return a >= b;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit [31:0] shift(int fn, bit [31:0] a, int amount);
    longint wide;
    int n;
    n = amount % 32;
    case (fn)
      SFN_SHL: return a << n;
      SFN_SHR: return a >> n;
      SFN_SRA: return $unsigned($signed(a) >>> n);
      SFN_ROR: begin
        if (n == 0) return a;
        return (a >> n) | (a << (32 - n));
      end
      SFN_SSHL: begin
        wide = longint'($signed(a)) <<< n;
        if (wide > longint'(32'sh7FFF_FFFF)) return 32'h7FFF_FFFF;
        if (wide < -longint'(64'sh8000_0000)) return 32'h8000_0000;
        return wide[31:0];
      end
      default: return '0;
    endcase
  endfunction

  function automatic bit [31:0] saturate(bit [31:0] a, int bits_minus_one);
    longint value;
    longint high;
    longint low;
    if (bits_minus_one >= 31) return a;
    value = longint'($signed(a));
    high = (longint'(1) << bits_minus_one) - 1;
    low = -(longint'(1) << bits_minus_one);
    if (value > high) value = high;
    if (value < low) value = low;
    return value[31:0];
  endfunction

  function automatic bit [39:0] product(int fn, bit [31:0] a, bit [31:0] b);
    bit [15:0] half_a;
    bit [15:0] half_b;
    bit [31:0] unsigned_product;
    bit signed [31:0] signed_product;
    half_a = fn[0] ? a[31:16] : a[15:0];
    half_b = fn[1] ? b[31:16] : b[15:0];
    if (fn[2]) begin
      unsigned_product = 32'(half_a) * 32'(half_b);
      return {8'h00, unsigned_product};
    end
    signed_product = $signed({{16{half_a[15]}}, half_a}) * $signed({{16{half_b[15]}}, half_b});
    return {{8{signed_product[31]}}, signed_product};
  endfunction

  function automatic bit [31:0] acc_readout(bit [39:0] acc, int shamt, int fn);
    bit [39:0] value;
    bit signed [39:0] shifted;
    value = acc;
    if (fn[0] && shamt != 0) value = value + (40'd1 << (shamt - 1));
    shifted = $signed(value) >>> shamt;
    if (fn[1]) begin
      if (shifted > 40'sh00_7FFF_FFFF) return 32'h7FFF_FFFF;
      if (shifted < -40'sh00_8000_0000) return 32'h8000_0000;
    end
    return shifted[31:0];
  endfunction

  function automatic bit [31:0] load_extract(int op, bit [31:0] word, int byte_offset);
    bit [15:0] half;
    bit [7:0] octet;
    half = byte_offset[1] ? word[31:16] : word[15:0];
    octet = word[8*(byte_offset%4)+:8];
    case (op)
      MEM_LDW: return word;
      MEM_LDH: return {{16{half[15]}}, half};
      MEM_LDHU: return {16'h0000, half};
      MEM_LDB: return {{24{octet[7]}}, octet};
      default: return {24'h000000, octet};
    endcase
  endfunction

  class pg_cluster_model;

    int num_cores;
    int num_units;
    int num_regs;
    int irq_lines;
    bit [2:0] unit_ops[MAX_CORES][MAX_UNITS];
    bit trace;

    // architectural state
    bit [31:0] gpr[MAX_CORES][64];
    bit gpr_unknown[MAX_CORES][64];
    bit predicate[MAX_CORES][8];
    bit predicate_unknown[MAX_CORES][8];
    bit [39:0] acc[MAX_CORES][4];
    bit acc_unknown[MAX_CORES][4];
    int pc[MAX_CORES];
    int loop_start[MAX_CORES][2];
    int loop_end[MAX_CORES][2];
    int loop_count[MAX_CORES][2];
    bit loop_active[MAX_CORES][2];
    int branch_target[MAX_CORES][$];
    int branch_remaining[MAX_CORES][$];
    bit branch_reti[MAX_CORES][$];
    int vbase[MAX_CORES];
    int entry[MAX_CORES];
    bit running[MAX_CORES];

    // memories
    bit [31:0] dtcm[MAX_CORES][DTCM_BYTES/4];
    bit [255:0] ptcm[MAX_CORES][PTCM_DEPTH];
    bit [31:0] ext_memory[bit [31:0]];
    int ext_error_line[bit [31:0]];

    // register block
    bit [31:0] task_word[MAX_CORES][8];
    int remap[MAX_CORES];
    int num_tasks;
    bit [31:0] boot_table;
    bit [31:0] win_base;

    // results
    bit [31:0] reg_writes[MAX_CORES][64][$];
    bit reg_write_known[MAX_CORES][64][$];
    bit pred_writes[MAX_CORES][8][$];
    bit [39:0] acc_writes[MAX_CORES][4][$];
    axi_write_t axi_writes[32][$];
    bit halted[MAX_CORES];
    int exception_count[MAX_CORES];
    int epc[MAX_CORES];
    int cause[MAX_CORES];
    string exception_reason[MAX_CORES];
    bit task_ended[MAX_CORES];
    int bundles_executed[MAX_CORES];
    int bus_error_count[MAX_CORES];
    int unmodelled_count[MAX_CORES];
    int core_task[MAX_CORES];
    int task_core[MAX_CORES];
    bit task_released[MAX_CORES];
    bit boot_done;
    bit boot_error;

    // set when a value that the model cannot know (cycle counter, unmodelled register)
    // reaches memory, control flow or a predicate guard. Later results of that core
    // are then not comparable.
    bit inexact[MAX_CORES];

    // fault map as the host wrote it, for the unrepairable-operation check
    bit [3*MAX_UNITS-1:0] fault_op[MAX_CORES];
    bit [2*MAX_UNITS-1:0] fault_mux[MAX_CORES];

    // effects of the bundle being executed
    protected model_write_t pending_reg[$];
    protected model_write_t pending_pred[$];
    protected model_write_t pending_acc[$];
    protected model_store_t pending_store[$];
    protected bit slot_unknown;

    `include "pg_model_repair.svh"
    `include "pg_model_irq.svh"
    `include "pg_model_debug.svh"

    function new(int cores, int units, int registers, logic [191:0] ops);
      bit use_default;
      num_cores = cores;
      num_units = units;
      num_regs = registers;
      irq_lines = 16;
      trace = 0;
      use_default = (ops == '0);
      for (int core = 0; core < MAX_CORES; core++) begin
        for (int unit = 0; unit < MAX_UNITS; unit++) begin
          unit_ops[core][unit] = '0;
          if (core < num_cores && unit < num_units) begin
            if (use_default) unit_ops[core][unit] = default_ops(unit);
            else unit_ops[core][unit] = ops[3*(core*num_units+unit)+:3];
          end
        end
        remap[core] = core;
        vbase[core] = DEFAULT_VBASE;
        entry[core] = 0;
        core_task[core] = NO_TASK;
        task_core[core] = NO_TASK;
        epc[core] = 0;
        cause[core] = 0;
        fault_op[core] = '0;
        fault_mux[core] = '0;
        pc[core] = 0;
        exception_reason[core] = "";
        for (int level = 0; level < 2; level++) begin
          loop_start[core][level] = 0;
          loop_end[core][level] = 0;
          loop_count[core][level] = 0;
        end
      end
      num_tasks = 0;
      boot_table = '0;
      win_base = '0;
      irq_clear();
      if (num_cores < 1 || num_cores > MAX_CORES) $error("model: NUM_CORES %0d out of range", num_cores);
      if (num_units < 2 || num_units > MAX_UNITS) $error("model: NUM_UNITS %0d out of range", num_units);
      if (num_regs != 32 && num_regs != 64) $error("model: NUM_REGS %0d out of range", num_regs);
    endfunction

    function bit [2:0] default_ops(int unit);
      bit [2:0] ops;
      ops = '0;
      ops[OPS_ALU] = 1'b1;
      // shifters on units 0, 2 and 3 unless load-store, the last unit too below five units
      if (unit == 0 || ((unit == 2 || unit == 3) && unit < num_units - 2) ||
          (unit == num_units - 1 && num_units < 5)) ops[OPS_SHIFT] = 1'b1;
      ops[OPS_MAC] = 1'b1;
      return ops;
    endfunction

    // external memory
    function void ext_write32(bit [31:0] addr, bit [31:0] data);
      ext_memory[addr >> 2] = data;
    endfunction

    function bit [31:0] ext_read32(bit [31:0] addr);
      if (ext_memory.exists(addr >> 2)) return ext_memory[addr >> 2];
      return '0;
    endfunction

    function void ext_error_addr(bit [31:0] addr, int resp);
      ext_error_line[addr >> 4] = resp;
    endfunction

    // direct access
    function void set_vbase(int core, int base);
      vbase[core] = base % PTCM_DEPTH;
    endfunction

    function void set_remap(int task_index, int core);
      remap[task_index] = core % 8;
    endfunction

    function void load_program(int core, bundle_t prog[$]);
      for (int index = 0; index < prog.size() && index < PTCM_DEPTH; index++) ptcm_write(core, index, prog[index]);
    endfunction

    function void ptcm_write(int core, int bundle, bundle_t value);
      bit [255:0] stored;
      stored = '0;
      for (int slot = 0; slot < num_units; slot++) stored[32*slot+:32] = value[32*slot+:32];
      ptcm[core][bundle % PTCM_DEPTH] = stored;
    endfunction

    function bundle_t ptcm_read(int core, int bundle);
      return ptcm[core][bundle % PTCM_DEPTH];
    endfunction

    function void dtcm_write32(int core, int offset, bit [31:0] data);
      dtcm[core][(offset % DTCM_BYTES) / 4] = data;
    endfunction

    function bit [31:0] dtcm_read32(int core, int offset);
      return dtcm[core][(offset % DTCM_BYTES) / 4];
    endfunction

    function bit [31:0] regs(int core, int r);
      return gpr[core][r];
    endfunction

    function bit pred(int core, int p);
      return (p == 0) ? 1'b1 : predicate[core][p];
    endfunction

    function bit [39:0] accumulator(int core, int a);
      return acc[core][a];
    endfunction

    function void start_core(int core, int entry_bundle);
      entry[core] = entry_bundle % PTCM_DEPTH;
      pc[core] = entry[core];
      running[core] = 1'b1;
      halted[core] = 1'b0;
      irq_mask[core] = 1'b0;
      branch_target[core].delete();
      branch_remaining[core].delete();
      branch_reti[core].delete();
    endfunction

    function bit any_running();
      for (int core = 0; core < num_cores; core++) if (running[core]) return 1'b1;
      return 1'b0;
    endfunction

    // execution
    function int run(int max_bundles);
      int total;
      bit stepped;
      total = 0;
      while (total < max_bundles) begin
        stepped = 1'b0;
        for (int core = 0; core < num_cores && total < max_bundles; core++) begin
          if (running[core]) begin
            step(core);
            total++;
            stepped = 1'b1;
          end
        end
        if (!stepped) break;
      end
      return total;
    endfunction

    function void step(int core);
      int address;
      bundle_t bundle;
      string reason;
      slot_t op0;
      bit control_taken;
      int control_op;
      bit [31:0] control_operand;
      bit control_unknown;
      bit branch_now;
      int new_target;
      int next;

      irq_boundary(core);
      address = pc[core];
      bundle = ptcm[core][address];
      if (trace) $display("model: core %0d pc %0d  %s", core, address, disasm_bundle(bundle, num_units));

      reason = check_bundle(core, bundle);
      if (reason != "") begin
        take_exception(core, address, reason);
        return;
      end
      if (unrepairable_slot(core, bundle) >= 0) begin
        take_unrepairable(core, address);
        return;
      end

      // read phase
      pending_reg.delete();
      pending_pred.delete();
      pending_acc.delete();
      pending_store.delete();
      control_taken = 1'b0;
      control_op = 0;
      control_operand = '0;
      control_unknown = 1'b0;
      for (int slot = 0; slot < num_units; slot++) begin
        slot_t s;
        s = bundle[32*slot+:32];
        if (f_class(s) == CLASS_NOP) continue;
        slot_unknown = 1'b0;
        if (!guard(core, s)) continue;
        case (f_class(s))
          CLASS_ALU: execute_alu(core, s);
          CLASS_SHIFT: execute_shift(core, s);
          CLASS_MAC: execute_mac(core, s);
          CLASS_MEM: execute_mem(core, s);
          default: begin
            control_taken = 1'b1;
            control_op = f_op(s);
            if (control_op == CTRL_JR || control_op == CTRL_LOOPR) control_operand = read_gpr(core, f_ra(s));
            if (control_op == CTRL_CALL)
              pending_reg.push_back('{f_rd(s), 40'(32'((address + 3) % PTCM_DEPTH)), 1'b0});
            control_unknown = slot_unknown;
          end
        endcase
      end

      // write phase
      foreach (pending_reg[index]) begin
        gpr[core][pending_reg[index].index] = pending_reg[index].value[31:0];
        gpr_unknown[core][pending_reg[index].index] = pending_reg[index].unknown;
        reg_writes[core][pending_reg[index].index].push_back(pending_reg[index].value[31:0]);
        reg_write_known[core][pending_reg[index].index].push_back(!pending_reg[index].unknown);
      end
      foreach (pending_pred[index]) begin
        if (pending_pred[index].index == 0) continue;
        predicate[core][pending_pred[index].index] = pending_pred[index].value[0];
        predicate_unknown[core][pending_pred[index].index] = pending_pred[index].unknown;
        pred_writes[core][pending_pred[index].index].push_back(pending_pred[index].value[0]);
      end
      foreach (pending_acc[index]) begin
        acc[core][pending_acc[index].index] = pending_acc[index].value;
        acc_unknown[core][pending_acc[index].index] = pending_acc[index].unknown;
        acc_writes[core][pending_acc[index].index].push_back(pending_acc[index].value);
      end
      foreach (pending_store[index]) store(core, pending_store[index]);
      bundles_executed[core]++;

      // control
      op0 = bundle[31:0];
      branch_now = 1'b0;
      new_target = 0;
      if (control_taken) begin
        if (control_unknown) inexact[core] = 1'b1;
        case (control_op)
          CTRL_BR, CTRL_CALL: begin
            branch_now = 1'b1;
            new_target = (address + int'($signed(f_imm16(op0)))) & (PTCM_DEPTH - 1);
          end
          CTRL_JR: begin
            branch_now = 1'b1;
            new_target = int'(control_operand[9:0]);
          end
          CTRL_RETI: begin
            branch_now = 1'b1;
            new_target = epc[core];
          end
          CTRL_LOOP, CTRL_LOOPR: begin
            int level;
            level = f_loop_level(op0);
            loop_start[core][level] = (address + 3) % PTCM_DEPTH;
            loop_end[core][level] = (address + f_loop_end(op0)) % PTCM_DEPTH;
            loop_count[core][level] = (control_op == CTRL_LOOP) ? f_loop_count(op0) : int'(control_operand[15:0]);
            loop_active[core][level] = 1'b1;
          end
          CTRL_HALT: begin
            halt_core(core);
            pc[core] = loop_next(core, address);
            return;
          end
          default: ;
        endcase
      end

      // next address
      next = -1;
      for (int index = 0; index < branch_remaining[core].size(); index++) begin
        branch_remaining[core][index]--;
        if (branch_remaining[core][index] == 0) begin
          next = branch_target[core][index];
          if (branch_reti[core][index]) irq_mask[core] = 1'b0;
        end
      end
      while (branch_remaining[core].size() > 0 && branch_remaining[core][0] <= 0) begin
        void'(branch_remaining[core].pop_front());
        void'(branch_target[core].pop_front());
        void'(branch_reti[core].pop_front());
      end
      if (branch_now) begin
        branch_target[core].push_back(new_target);
        branch_remaining[core].push_back(2);
        branch_reti[core].push_back(control_op == CTRL_RETI);
      end
      if (next < 0) next = loop_next(core, address);
      pc[core] = next;
    endfunction

    protected function int loop_next(int core, int address);
      for (int level = 1; level >= 0; level--) begin
        if (loop_active[core][level] && loop_end[core][level] == address) begin
          if (loop_count[core][level] > 1) begin
            loop_count[core][level]--;
            return loop_start[core][level];
          end
          loop_active[core][level] = 1'b0;
        end
      end
      return (address + 1) % PTCM_DEPTH;
    endfunction

    protected function void halt_core(int core);
      running[core] = 1'b0;
      halted[core] = 1'b1;
      branch_target[core].delete();
      branch_remaining[core].delete();
      branch_reti[core].delete();
      if (core_task[core] != NO_TASK) task_ended[core_task[core]] = 1'b1;
    endfunction

    protected function void take_exception(int core, int address, string reason);
      if (trace) $display("model: core %0d illegal bundle at %0d: %s", core, address, reason);
      exception_count[core]++;
      exception_reason[core] = reason;
      epc[core] = address;
      cause[core] = CAUSE_ILLEGAL;
      branch_target[core].delete();
      branch_remaining[core].delete();
      branch_reti[core].delete();
      pc[core] = vbase[core];
    endfunction

    // operands
    protected function bit [31:0] read_gpr(int core, int r);
      slot_unknown |= gpr_unknown[core][r];
      return gpr[core][r];
    endfunction

    protected function bit read_pred(int core, int p);
      if (p == 0) return 1'b1;
      slot_unknown |= predicate_unknown[core][p];
      return predicate[core][p];
    endfunction

    protected function bit [39:0] read_acc(int core, int a);
      slot_unknown |= acc_unknown[core][a];
      return acc[core][a];
    endfunction

    protected function bit guard(int core, slot_t s);
      bit value;
      value = read_pred(core, f_pred(s));
      if (slot_unknown) inexact[core] = 1'b1;
      slot_unknown = 1'b0;
      return f_sense(s) ? !value : value;
    endfunction

    protected function void write_reg(int r, bit [31:0] value);
      pending_reg.push_back('{r, 40'(value), slot_unknown});
    endfunction

    // operation classes
    protected function void execute_alu(int core, slot_t s);
      bit [31:0] a;
      bit [31:0] imm;
      imm = f_imm10(s);
      case (f_op(s))
        ALU_RR: begin
          if (f_fn(s) == FN_MFSR) write_reg(f_rd(s), special_register(core, f_ra(s)));
          else if (f_fn(s) == FN_MOV) write_reg(f_rd(s), read_gpr(core, f_ra(s)));
          else begin
            a = read_gpr(core, f_ra(s));
            write_reg(f_rd(s), alu_rr(f_fn(s), a, read_gpr(core, f_rb(s))));
          end
        end
        ALU_ADDI: write_reg(f_rd(s), read_gpr(core, f_ra(s)) + imm);
        ALU_MOVI: write_reg(f_rd(s), f_imm16(s));
        ALU_MOVHI: begin
          a = read_gpr(core, f_rd(s));
          write_reg(f_rd(s), {s[15:0], a[15:0]});
        end
        ALU_CMP: begin
          a = read_gpr(core, f_ra(s));
          pending_pred.push_back('{f_pd(s), 40'(compare(f_cond(s), a, read_gpr(core, f_rb(s)))), slot_unknown});
        end
        ALU_CMPI: begin
          a = read_gpr(core, f_ra(s));
          pending_pred.push_back('{f_pd(s), 40'(compare(f_cond(s), a, imm)), slot_unknown});
        end
        ALU_ANDI: write_reg(f_rd(s), read_gpr(core, f_ra(s)) & imm);
        default: write_reg(f_rd(s), read_gpr(core, f_ra(s)) | imm);
      endcase
    endfunction

    protected function bit [31:0] special_register(int core, int index);
      case (index)
        SR_CORE_ID: return 32'(core);
        SR_TASK_ID: return 32'(task_of_core(core));
        SR_EPC: return 32'(epc[core]);
        SR_CAUSE: return 32'(cause[core]);
        SR_CYCLE: begin
          slot_unknown = 1'b1;
          return UNKNOWN_VALUE;
        end
        default: return '0;
      endcase
    endfunction

    function int task_of_core(int core);
      for (int task_index = 0; task_index < num_tasks && task_index < num_cores; task_index++)
        if (remap[task_index] == core) return task_index;
      return 0;
    endfunction

    protected function void execute_shift(int core, slot_t s);
      bit [31:0] a;
      bit [31:0] b;
      a = read_gpr(core, f_ra(s));
      case (f_op(s))
        SHIFT_RR: begin
          b = read_gpr(core, f_rb(s));
          write_reg(f_rd(s), shift(f_fn(s), a, int'(b[4:0])));
        end
        SHIFT_RI: write_reg(f_rd(s), shift(f_fn(s), a, f_shamt(s)));
        default: write_reg(f_rd(s), saturate(a, f_shamt(s)));
      endcase
    endfunction

    protected function void execute_mac(int core, slot_t s);
      bit [31:0] a;
      bit [31:0] b;
      bit [39:0] p;
      bit [39:0] current;
      case (f_op(s))
        MAC_MUL, MAC_MAC, MAC_MSU, MAC_MACZ: begin
          a = read_gpr(core, f_ra(s));
          b = read_gpr(core, f_rb(s));
          p = product(f_fn(s), a, b);
          case (f_op(s))
            MAC_MUL: write_reg(f_rd(s), p[31:0]);
            MAC_MACZ: pending_acc.push_back('{f_acc(s), p, slot_unknown});
            MAC_MAC: begin
              current = read_acc(core, f_acc(s));
              pending_acc.push_back('{f_acc(s), current + p, slot_unknown});
            end
            default: begin
              current = read_acc(core, f_acc(s));
              pending_acc.push_back('{f_acc(s), current - p, slot_unknown});
            end
          endcase
        end
        MAC_ACCRD: begin
          current = read_acc(core, f_acc_src(s));
          write_reg(f_rd(s), acc_readout(current, f_shamt(s), f_fn(s)));
        end
        default: begin
          a = read_gpr(core, f_ra(s));
          pending_acc.push_back('{f_acc(s), {{8{a[31]}}, a}, slot_unknown});
        end
      endcase
    endfunction

    protected function void execute_mem(int core, slot_t s);
      bit [31:0] addr;
      bit [31:0] word;
      bit [31:0] data;
      int op;
      int size;
      op = f_op(s);
      addr = read_gpr(core, f_ra(s)) + f_imm10(s);
      size = (op == MEM_LDW || op == MEM_STW) ? 4 : (op == MEM_LDB || op == MEM_LDBU || op == MEM_STB) ? 1 : 2;
      addr = addr & ~(32'(size) - 32'd1);
      if (op >= MEM_STW) begin
        data = read_gpr(core, f_rd(s));
        if (slot_unknown) inexact[core] = 1'b1;
        pending_store.push_back('{addr, size, data});
        return;
      end
      if (slot_unknown) inexact[core] = 1'b1;
      slot_unknown = 1'b0;
      if (addr < DTCM_BYTES) word = dtcm[core][addr[15:2]];
      else begin
        int resp;
        bit unknown;
        resp = cluster_read32(core, {addr[31:2], 2'b00}, word, unknown);
        slot_unknown = unknown;
        if (resp != RESP_OKAY) begin
          bus_error_count[core]++;
          word = '0;
        end
      end
      write_reg(f_rd(s), load_extract(op, word, int'(addr[1:0])));
    endfunction

    protected function void store(int core, model_store_t st);
      bit [31:0] data;
      bit [3:0] strobes;
      int lane;
      lane = int'(st.addr[1:0]);
      case (st.size)
        4: begin
          data = st.data;
          strobes = 4'b1111;
        end
        2: begin
          data = {2{st.data[15:0]}};
          strobes = 4'b0011 << lane;
        end
        default: begin
          data = {4{st.data[7:0]}};
          strobes = 4'b0001 << lane;
        end
      endcase
      if (!write_allowed(FW_LSU, core, st.addr)) begin
        firewall_refuse(core, st.addr);
        bus_error_count[core]++;
        return;
      end
      if (st.addr < DTCM_BYTES) begin
        for (int index = 0; index < 4; index++)
          if (strobes[index]) dtcm[core][st.addr[15:2]][8*index+:8] = data[8*index+:8];
        return;
      end
      if (cluster_write(core, core, {st.addr[31:2], 2'b00}, data, strobes) != RESP_OKAY) bus_error_count[core]++;
    endfunction

    protected function bit [31:0] strobe_mask(bit [3:0] strobes);
      bit [31:0] mask;
      for (int index = 0; index < 4; index++) mask[8*index+:8] = {8{strobes[index]}};
      return mask;
    endfunction

    // cluster address map
    // the initiator is a core index for a core's load-store or transfer port and -1
    // for the coordinator, which has no own-TCM alias.
    function int cluster_read32(int initiator, bit [31:0] addr, output bit [31:0] data, output bit unknown);
      int target;
      bit [31:0] offset;
      data = '0;
      unknown = 1'b0;
      offset = addr & 32'h000F_FFFF;
      if (addr < DTCM_BYTES) begin
        if (initiator < 0) return RESP_DECERR;
        data = dtcm[initiator][addr[15:2]];
        return RESP_OKAY;
      end
      if (addr >= ADDR_EXT_BASE) begin
        if (ext_error_line.exists(addr >> 4)) return ext_error_line[addr >> 4];
        data = ext_read32(addr);
        return RESP_OKAY;
      end
      if (addr >= ADDR_DTCM_BASE && addr < ADDR_PTCM_BASE) begin
        target = dtcm_window_core(addr);
        if (target < 0) return RESP_DECERR;
        data = dtcm[target][offset[15:2]];
        return RESP_OKAY;
      end
      if (addr >= ADDR_PTCM_BASE && addr < ADDR_CSR_BASE) begin
        target = int'((addr - ADDR_PTCM_BASE) >> WINDOW_SHIFT);
        if (target >= num_cores || offset >= 32'(PTCM_DEPTH * BUNDLE_STRIDE)) return RESP_DECERR;
        data = ptcm[target][offset[14:5]][32*offset[4:2]+:32];
        return RESP_OKAY;
      end
      if (addr >= ADDR_CSR_BASE && addr < ADDR_CSR_BASE + CSR_BYTES) begin
        data = reg_read(int'(addr[15:0]), unknown);
        // a core's read of the pending bits depends on when it runs
        if (initiator >= 0 && (int'(addr[15:0]) & 'hFFFC) == REG_IRQ_PENDING) begin
          unknown = 1'b1;
          data = UNKNOWN_VALUE;
        end
        if (unknown && initiator >= 0) unmodelled_count[initiator]++;
        return RESP_OKAY;
      end
      return RESP_DECERR;
    endfunction

    // writes one word with byte strobes. The AXI ID is the initiator's, and only
    // writes to external memory use it.
    function int cluster_write(int initiator, int axi_id, bit [31:0] addr, bit [31:0] data, bit [3:0] strobes);
      int target;
      bit [31:0] offset;
      bit [31:0] mask;
      mask = strobe_mask(strobes);
      offset = addr & 32'h000F_FFFF;
      if (addr < DTCM_BYTES) begin
        if (initiator < 0) return RESP_DECERR;
        if (strobes != 4'b1111) return RESP_SLVERR;
        dtcm[initiator][addr[15:2]] = data;
        return RESP_OKAY;
      end
      if (addr >= ADDR_EXT_BASE) begin
        axi_write_t beat;
        beat.addr = addr & ~32'hF;
        beat.data = 128'(data & mask) << (32 * addr[3:2]);
        beat.strb = 16'(strobes) << (4 * addr[3:2]);
        axi_writes[axi_id].push_back(beat);
        if (ext_error_line.exists(addr >> 4)) return ext_error_line[addr >> 4];
        ext_memory[addr >> 2] = (ext_read32(addr) & ~mask) | (data & mask);
        return RESP_OKAY;
      end
      if (addr >= ADDR_DTCM_BASE && addr < ADDR_PTCM_BASE) begin
        target = dtcm_window_core(addr);
        if (target < 0) return RESP_DECERR;
        if (strobes != 4'b1111) return RESP_SLVERR;
        dtcm[target][offset[15:2]] = data;
        return RESP_OKAY;
      end
      if (addr >= ADDR_PTCM_BASE && addr < ADDR_CSR_BASE) begin
        target = int'((addr - ADDR_PTCM_BASE) >> WINDOW_SHIFT);
        if (target >= num_cores || offset >= 32'(PTCM_DEPTH * BUNDLE_STRIDE)) return RESP_DECERR;
        // a single word never completes a bundle half, so the write is refused.
        return RESP_SLVERR;
      end
      if (addr >= ADDR_CSR_BASE && addr < ADDR_CSR_BASE + CSR_BYTES) begin
        if (!reg_write(int'(addr[15:0]), data, strobes) && initiator >= 0) begin
          unmodelled_count[initiator]++;
          inexact[initiator] = 1'b1;
        end
        return RESP_OKAY;
      end
      return RESP_DECERR;
    endfunction

    protected function int dtcm_window_core(bit [31:0] addr);
      int index;
      int core;
      if (int'(addr[19:0]) >= DTCM_BYTES) return -1;
      if (addr < ADDR_TASK_BASE) begin
        index = int'((addr - ADDR_DTCM_BASE) >> WINDOW_SHIFT);
        return (index < num_cores) ? index : -1;
      end
      index = int'((addr - ADDR_TASK_BASE) >> WINDOW_SHIFT);
      if (index >= num_cores) return -1;
      core = remap[index];
      return (core < num_cores) ? core : -1;
    endfunction

    // register block
    function bit [31:0] reg_read32(int offset);
      bit unknown;
      return reg_read(offset, unknown);
    endfunction

    function void reg_write32(int offset, bit [31:0] data);
      void'(reg_write(offset, data, 4'b1111));
    endfunction

    // returns the register value, with unknown set for registers the model does not keep.
    function bit [31:0] reg_read(int offset, output bit unknown);
      int index;
      int word;
      unknown = 1'b0;
      offset = offset & 'hFFFC;
      case (offset)
        REG_ID: return ID_VALUE;
        REG_CONFIG: return {8'h00, 8'(irq_lines), 8'(num_regs), 4'(num_units), 4'(num_cores)};
        REG_BOOT_TABLE: return boot_table;
        REG_NUM_TASKS: return 32'(num_tasks);
        REG_WIN_BASE: return win_base & 32'hFFFF_0000;
        REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_BOOT_CYCLES: begin
          unknown = 1'b1;
          return UNKNOWN_VALUE;
        end
        default: ;
      endcase
      if (offset >= REG_UNIT_OPS && offset < REG_UNIT_OPS + 4 * MAX_CORES) begin
        index = (offset - REG_UNIT_OPS) / 4;
        if (index >= num_cores) return '0;
        return unit_ops_word(index);
      end
      if (offset >= REG_TASK_BASE && offset < REG_REMAP_BASE) begin
        index = (offset - REG_TASK_BASE) / REG_TASK_STRIDE;
        word = ((offset - REG_TASK_BASE) % REG_TASK_STRIDE) / 4;
        return task_word[index][word];
      end
      if (offset >= REG_REMAP_BASE && offset < REG_REMAP_BASE + 4 * MAX_CORES) begin
        index = (offset - REG_REMAP_BASE) / 4;
        return 32'(remap[index]);
      end
      if (offset >= REG_CORE_BASE && offset < REG_CORE_BASE + REG_CORE_STRIDE * MAX_CORES) begin
        index = (offset - REG_CORE_BASE) / REG_CORE_STRIDE;
        word = (offset - REG_CORE_BASE) % REG_CORE_STRIDE;
        if (index < num_cores) begin
          case (word)
            CREG_ENTRY: return 32'(entry[index]);
            CREG_VBASE: return 32'(vbase[index]);
            CREG_EPC: return 32'(epc[index]);
            CREG_CAUSE: return 32'(cause[index]);
            default: ;
          endcase
        end
        unknown = 1'b1;
        return UNKNOWN_VALUE;
      end
      if (offset >= REG_XFER_BASE && offset < REG_XFER_BASE + REG_XFER_STRIDE * MAX_CORES) begin
        unknown = 1'b1;
        return UNKNOWN_VALUE;
      end
      if (offset >= REG_IRQ_ROUTE && offset < REG_IRQ_ROUTE + 4 * IRQ_SOURCES)
        return 32'(irq_route[(offset - REG_IRQ_ROUTE) / 4]);
      if (offset == REG_IRQ_PENDING) return irq_pending;
      return '0;
    endfunction

    // returns 0 when the write reaches a register the model does not keep.
    function bit reg_write(int offset, bit [31:0] data, bit [3:0] strobes);
      bit [31:0] mask;
      int index;
      int word;
      mask = strobe_mask(strobes);
      offset = offset & 'hFFFC;
      case (offset)
        REG_ID, REG_CONFIG, REG_BOOT_CYCLES: return 1'b1;
        REG_BOOT_TABLE: begin
          boot_table = (boot_table & ~mask) | (data & mask);
          return 1'b1;
        end
        REG_NUM_TASKS: begin
          if (strobes[0]) num_tasks = int'(data[3:0]);
          return 1'b1;
        end
        REG_WIN_BASE: begin
          win_base = (win_base & ~mask) | (data & mask);
          return 1'b1;
        end
        REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE: return 1'b0;
        default: ;
      endcase
      if (offset >= REG_UNIT_OPS && offset < REG_UNIT_OPS + 4 * MAX_CORES) return 1'b1;
      if (offset >= REG_TASK_BASE && offset < REG_REMAP_BASE) begin
        index = (offset - REG_TASK_BASE) / REG_TASK_STRIDE;
        word = ((offset - REG_TASK_BASE) % REG_TASK_STRIDE) / 4;
        task_word[index][word] = (task_word[index][word] & ~mask) | (data & mask);
        return 1'b1;
      end
      if (offset >= REG_REMAP_BASE && offset < REG_REMAP_BASE + 4 * MAX_CORES) begin
        index = (offset - REG_REMAP_BASE) / 4;
        if (strobes[0]) remap[index] = int'(data[2:0]);
        return 1'b1;
      end
      if (offset >= REG_CORE_BASE && offset < REG_CORE_BASE + REG_CORE_STRIDE * MAX_CORES) begin
        index = (offset - REG_CORE_BASE) / REG_CORE_STRIDE;
        word = (offset - REG_CORE_BASE) % REG_CORE_STRIDE;
        if (index >= num_cores) return 1'b1;
        case (word)
          CREG_ENTRY: begin
            entry[index] = int'(((32'(entry[index]) & ~mask) | (data & mask)) & 32'h3FF);
            return 1'b1;
          end
          CREG_VBASE: begin
            vbase[index] = int'(((32'(vbase[index]) & ~mask) | (data & mask)) & 32'h3FF);
            return 1'b1;
          end
          CREG_STATE, CREG_EPC, CREG_CAUSE, CREG_CYCLES, CREG_BUNDLES: return 1'b1;
          default: return 1'b0;
        endcase
      end
      if (offset >= REG_XFER_BASE && offset < REG_XFER_BASE + REG_XFER_STRIDE * MAX_CORES) return 1'b0;
      if (offset >= REG_IRQ_ROUTE && offset < REG_IRQ_ROUTE + 4 * IRQ_SOURCES) begin
        index = (offset - REG_IRQ_ROUTE) / 4;
        irq_route[index] = (irq_route[index] & ~mask[7:0]) | (data[7:0] & mask[7:0]);
        return 1'b1;
      end
      if (offset == REG_IRQ_PENDING) begin
        irq_pending &= ~(data & mask);
        return 1'b1;
      end
      return 1'b1;
    endfunction

    function bit [31:0] unit_ops_word(int core);
      bit [31:0] word;
      word = '0;
      for (int unit = 0; unit < num_units; unit++) word[3*unit+:3] = unit_ops[core][unit];
      return word;
    endfunction

    // legality
    // returns an empty string for a legal bundle, otherwise the first reason found.
    function string check_bundle(int core, bundle_t bundle);
      bit reg_written[64];
      bit pred_written[8];
      bit acc_written[4];
      string reason;
      for (int index = 0; index < 64; index++) reg_written[index] = 1'b0;
      for (int index = 0; index < 8; index++) pred_written[index] = 1'b0;
      for (int index = 0; index < 4; index++) acc_written[index] = 1'b0;
      for (int slot = 0; slot < num_units; slot++) begin
        slot_t s;
        int cls;
        int op;
        int fn;
        int uses[$];
        int reg_dest;
        int pred_dest;
        int acc_dest;
        s = bundle[32*slot+:32];
        cls = f_class(s);
        op = f_op(s);
        fn = f_fn(s);
        reg_dest = -1;
        pred_dest = -1;
        acc_dest = -1;
        reason = "";
        uses.delete();
        case (cls)
          CLASS_NOP: continue;
          CLASS_ALU: begin
            if (!unit_ops[core][slot][OPS_ALU]) reason = "no alu on unit";
            case (op)
              ALU_RR: begin
                if (fn > FN_MFSR) reason = "illegal alu function";
                else if (fn == FN_MFSR) reg_dest = f_rd(s);
                else if (fn == FN_MOV) begin
                  reg_dest = f_rd(s);
                  uses.push_back(f_ra(s));
                end else begin
                  reg_dest = f_rd(s);
                  uses.push_back(f_ra(s));
                  uses.push_back(f_rb(s));
                end
              end
              ALU_MOVI, ALU_MOVHI: reg_dest = f_rd(s);
              ALU_CMP: begin
                if (f_cond(s) > COND_GEU) reason = "illegal compare condition";
                pred_dest = f_pd(s);
                uses.push_back(f_ra(s));
                uses.push_back(f_rb(s));
              end
              ALU_CMPI: begin
                if (f_cond(s) > COND_GEU) reason = "illegal compare condition";
                pred_dest = f_pd(s);
                uses.push_back(f_ra(s));
              end
              default: begin
                reg_dest = f_rd(s);
                uses.push_back(f_ra(s));
              end
            endcase
          end
          CLASS_SHIFT: begin
            if (!unit_ops[core][slot][OPS_SHIFT]) reason = "no shifter on unit";
            if (op > SHIFT_SAT) reason = "illegal shift op";
            else if (op != SHIFT_SAT && fn > SFN_SSHL) reason = "illegal shift function";
            reg_dest = f_rd(s);
            uses.push_back(f_ra(s));
            if (op == SHIFT_RR) uses.push_back(f_rb(s));
          end
          CLASS_MAC: begin
            if (!unit_ops[core][slot][OPS_MAC]) reason = "no multiply-accumulate on unit";
            case (op)
              MAC_MUL: begin
                reg_dest = f_rd(s);
                uses.push_back(f_ra(s));
                uses.push_back(f_rb(s));
              end
              MAC_MAC, MAC_MSU, MAC_MACZ: begin
                acc_dest = f_acc(s);
                uses.push_back(f_ra(s));
                uses.push_back(f_rb(s));
              end
              MAC_ACCRD: reg_dest = f_rd(s);
              MAC_ACCWR: begin
                acc_dest = f_acc(s);
                uses.push_back(f_ra(s));
              end
              default: reason = "illegal mac op";
            endcase
          end
          CLASS_MEM: begin
            if (slot < num_units - 2) reason = "memory operation outside the load-store slots";
            if (op <= MEM_LDBU) reg_dest = f_rd(s);
            else uses.push_back(f_rd(s));
            uses.push_back(f_ra(s));
          end
          CLASS_CTRL: begin
            if (slot != 0) reason = "control operation outside slot 0";
            case (op)
              CTRL_CALL: reg_dest = f_rd(s);
              CTRL_JR: uses.push_back(f_ra(s));
              CTRL_LOOP: if (f_loop_end(s) < 3) reason = "loop end offset below 3";
              CTRL_LOOPR: begin
                if (f_loop_end(s) < 3) reason = "loop end offset below 3";
                uses.push_back(f_ra(s));
              end
              CTRL_BR, CTRL_RETI, CTRL_HALT: ;
              default: reason = "illegal control op";
            endcase
          end
          default: reason = "illegal class";
        endcase
        if (reg_dest >= 0) uses.push_back(reg_dest);
        foreach (uses[index]) if (uses[index] >= num_regs) reason = "register field at or above NUM_REGS";
        if (reg_dest >= 0) begin
          if (reg_written[reg_dest]) reason = "duplicate register destination";
          reg_written[reg_dest] = 1'b1;
        end
        if (pred_dest >= 0) begin
          if (pred_written[pred_dest]) reason = "duplicate predicate destination";
          pred_written[pred_dest] = 1'b1;
        end
        if (acc_dest >= 0) begin
          if (acc_written[acc_dest]) reason = "duplicate accumulator destination";
          acc_written[acc_dest] = 1'b1;
        end
        if (reason != "") return $sformatf("slot %0d: %s", slot, reason);
      end
      return "";
    endfunction

    // boot
    function void set_task(int task_index, bit [31:0] prog_addr, bit [31:0] prog_len, bit [31:0] data_addr,
                           bit [31:0] data_len, bit [31:0] data_dst, bit [31:0] entry_bundle, bit [31:0] req);
      task_word[task_index][TASK_PROG_ADDR] = prog_addr;
      task_word[task_index][TASK_PROG_LEN] = prog_len;
      task_word[task_index][TASK_DATA_ADDR] = data_addr;
      task_word[task_index][TASK_DATA_LEN] = data_len;
      task_word[task_index][TASK_DATA_DST] = data_dst;
      task_word[task_index][TASK_ENTRY] = entry_bundle;
      task_word[task_index][TASK_REQ] = req;
      task_word[task_index][TASK_FLAGS] = '0;
    endfunction

    function void boot_from_table(bit [31:0] table_addr);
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
        count = num_cores;
      end
      for (int task_index = 0; task_index < count; task_index++) begin
        for (int index = 0; index < 8; index++) begin
          if (cluster_read32(-1, table_addr + 32'(16 + 32 * task_index + 4 * index), word, unknown) != RESP_OKAY) begin
            boot_error = 1'b1;
            return;
          end
          task_word[task_index][index] = word;
        end
      end
      boot_from_registers(count);
    endfunction

    function void boot_from_registers(int count);
      num_tasks = count;
      for (int task_index = 0; task_index < count && task_index < num_cores; task_index++) begin
        int core;
        core = remap[task_index];
        if (core >= num_cores) begin
          boot_error = 1'b1;
          continue;
        end
        core_task[core] = task_index;
        task_core[task_index] = core;
        if (!load_task(task_index, core)) begin
          boot_error = 1'b1;
          continue;
        end
        task_released[task_index] = 1'b1;
        start_core(core, int'(task_word[task_index][TASK_ENTRY] % PTCM_DEPTH));
      end

      // idle cores and failed loads
      for (int core = 0; core < num_cores; core++) begin
        if (!running[core]) halted[core] = 1'b1;
      end
      boot_done = 1'b1;
    endfunction

    // the transfer controller's chain is modelled as plain 16-byte beat copies,
    // program image first. The first failing beat stops the chain.
    protected function bit load_task(int task_index, int core);
      bit [31:0] prog_addr;
      bit [31:0] data_addr;
      int prog_len;
      int data_len;
      int data_dst;
      bit [31:0] word;
      bit unknown;
      bit [255:0] image;
      int last_half;
      prog_addr = task_word[task_index][TASK_PROG_ADDR];
      prog_len = int'(task_word[task_index][TASK_PROG_LEN]);
      data_addr = task_word[task_index][TASK_DATA_ADDR];
      data_len = int'(task_word[task_index][TASK_DATA_LEN]);
      data_dst = int'(task_word[task_index][TASK_DATA_DST]);
      last_half = (num_units - 1) / 4;
      for (int bundle = 0; bundle < prog_len; bundle++) begin
        if (bundle >= PTCM_DEPTH) return 1'b0;
        image = '0;
        for (int half = 0; half < 2; half++) begin
          for (int index = 0; index < 4; index++) begin
            if (cluster_read32(core, prog_addr + 32'(32 * bundle + 16 * half + 4 * index), word, unknown) != RESP_OKAY)
              return 1'b0;
            image[128*half+32*index+:32] = word;
          end
          if (half == last_half) ptcm_write(core, bundle, image);
        end
      end
      for (int beat = 0; beat < (data_len + 15) / 16; beat++) begin
        bit [31:0] line[4];
        if (data_dst + 16 * beat + 16 > DEFECT_BASE) return 1'b0;
        for (int index = 0; index < 4; index++)
          if (cluster_read32(core, data_addr + 32'(16 * beat + 4 * index), line[index], unknown) != RESP_OKAY) return 1'b0;
        for (int index = 0; index < 4; index++) dtcm[core][(data_dst + 16 * beat + 4 * index) / 4] = line[index];
      end
      return 1'b1;
    endfunction

    // operator and mux bits of a core's fault map, in the FMAP_OP and FMAP_MUX layout
    function void set_fault_map(int core, bit [31:0] op_word, bit [31:0] mux_word);
      fault_op[core] = op_word[3*MAX_UNITS-1:0];
      fault_mux[core] = mux_word[2*MAX_UNITS-1:0];
    endfunction

    // read-port muxes an operation takes its register operands through
    function void operand_use(slot_t s, output bit use_a, output bit use_b);
      use_a = 1'b0;
      use_b = 1'b0;
      case (f_class(s))
        CLASS_ALU:
          case (f_op(s))
            ALU_RR: begin
              use_a = (f_fn(s) != FN_MFSR);
              use_b = (f_fn(s) != FN_MFSR && f_fn(s) != FN_MOV);
            end
            ALU_CMP: begin
              use_a = 1'b1;
              use_b = 1'b1;
            end
            ALU_MOVI: ;
            default: use_a = 1'b1;
          endcase
        CLASS_SHIFT: begin
          use_a = 1'b1;
          use_b = (f_op(s) == SHIFT_RR);
        end
        CLASS_MAC: begin
          use_a = (f_op(s) != MAC_ACCRD);
          use_b = (f_op(s) != MAC_ACCRD && f_op(s) != MAC_ACCWR);
        end
        CLASS_MEM: begin
          use_a = 1'b1;
          use_b = (f_op(s) >= MEM_STW);
        end
        default: ;
      endcase
    endfunction

    // conditions 1 and 2 of the capability rule
    function bit static_capable(int core, int unit, slot_t s);
      bit use_a;
      bit use_b;
      int needed;
      if (unit >= num_units) return 1'b0;
      case (f_class(s))
        CLASS_NOP: return 1'b1;
        CLASS_CTRL: return unit == 0;
        CLASS_MEM: if (unit < num_units - 2) return 1'b0;
        default: begin
          needed = (f_class(s) == CLASS_ALU) ? OPS_ALU : (f_class(s) == CLASS_SHIFT) ? OPS_SHIFT : OPS_MAC;
          if (!unit_ops[core][unit][needed] || fault_op[core][3*unit+needed]) return 1'b0;
        end
      endcase
      operand_use(s, use_a, use_b);
      if (use_a && fault_mux[core][2*unit]) return 1'b0;
      if (use_b && fault_mux[core][2*unit+1]) return 1'b0;
      return 1'b1;
    endfunction

    // lowest slot whose operation no unit of the core can run, or -1
    function int unrepairable_slot(int core, bundle_t bundle);
      for (int slot = 0; slot < num_units; slot++) begin
        slot_t s;
        bit capable;
        s = bundle[32*slot+:32];
        if (f_class(s) == CLASS_NOP || f_class(s) == CLASS_CTRL) continue;
        capable = 1'b0;
        for (int unit = 0; unit < num_units; unit++) if (static_capable(core, unit, s)) capable = 1'b1;
        if (!capable) return slot;
      end
      return -1;
    endfunction

    // the bundle does not issue and the core halts in the exception state
    protected function void take_unrepairable(int core, int address);
      if (trace) $display("model: core %0d unrepairable operation at %0d", core, address);
      epc[core] = address;
      cause[core] = CAUSE_UNREPAIR;
      halt_core(core);
    endfunction

  endclass

endpackage
