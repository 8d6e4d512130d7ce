package pg_test_pkg;

  import pg_isa_pkg::*;
  import pg_tb_pkg::*;

  // external memory layout used by every test
  localparam bit [31:0] TABLE_ADDR = 32'h4000_0000;
  localparam bit [31:0] PROG_AREA = 32'h4001_0000;
  localparam bit [31:0] PROG_STRIDE = 32'h0000_8000;
  localparam bit [31:0] DATA_AREA = 32'h4010_0000;
  localparam bit [31:0] DATA_STRIDE = 32'h0001_0000;
  localparam bit [31:0] SCRATCH_AREA = 32'h4020_0000;
  localparam bit [31:0] SCRATCH_STRIDE = 32'h0000_1000;

  // data TCM layout of the test programs
  localparam int DATA_DST = 'h1000;
  localparam int DATA_BYTES = 'h800;
  localparam int STORE_AREA = 'h2000;

  // resources an operation reads and writes: registers 0..63, predicates 64..71,
  // accumulators 72..75, data memory 80
  localparam int RES_PRED = 64;
  localparam int RES_ACC = 72;
  localparam int RES_MEMORY = 80;

  function automatic void op_resources(slot_t op, ref int reads[$], ref int writes[$]);
    int cls;
    int code;
    cls = f_class(op);
    code = f_op(op);
    reads.delete();
    writes.delete();
    if (cls == CLASS_NOP) return;
    if (f_pred(op) != 0) reads.push_back(RES_PRED + f_pred(op));
    case (cls)
      CLASS_ALU:
        case (code)
          ALU_RR: begin
            if (f_fn(op) != FN_MFSR) reads.push_back(f_ra(op));
            if (f_fn(op) != FN_MFSR && f_fn(op) != FN_MOV) reads.push_back(f_rb(op));
            writes.push_back(f_rd(op));
          end
          ALU_MOVI: writes.push_back(f_rd(op));
          ALU_MOVHI: begin
            reads.push_back(f_rd(op));
            writes.push_back(f_rd(op));
          end
          ALU_CMP: begin
            reads.push_back(f_ra(op));
            reads.push_back(f_rb(op));
            writes.push_back(RES_PRED + f_pd(op));
          end
          ALU_CMPI: begin
            reads.push_back(f_ra(op));
            writes.push_back(RES_PRED + f_pd(op));
          end
          default: begin
            reads.push_back(f_ra(op));
            writes.push_back(f_rd(op));
          end
        endcase
      CLASS_SHIFT: begin
        reads.push_back(f_ra(op));
        if (code == SHIFT_RR) reads.push_back(f_rb(op));
        writes.push_back(f_rd(op));
      end
      CLASS_MAC:
        case (code)
          MAC_MUL: begin
            reads.push_back(f_ra(op));
            reads.push_back(f_rb(op));
            writes.push_back(f_rd(op));
          end
          MAC_ACCRD: begin
            reads.push_back(RES_ACC + f_acc_src(op));
            writes.push_back(f_rd(op));
          end
          MAC_ACCWR: begin
            reads.push_back(f_ra(op));
            writes.push_back(RES_ACC + f_acc(op));
          end
          default: begin
            reads.push_back(f_ra(op));
            reads.push_back(f_rb(op));
            if (code != MAC_MACZ) reads.push_back(RES_ACC + f_acc(op));
            writes.push_back(RES_ACC + f_acc(op));
          end
        endcase
      CLASS_MEM: begin
        reads.push_back(f_ra(op));
        if (code >= MEM_STW) begin
          reads.push_back(f_rd(op));
          writes.push_back(RES_MEMORY);
        end else begin
          reads.push_back(RES_MEMORY);
          writes.push_back(f_rd(op));
        end
      end
      default: ;
    endcase
  endfunction

  // operator mix of one core
  class pg_core_view;
    int core;
    int num_units;
    int num_regs;
    bit [2:0] ops[MAX_UNITS];

    function new(int core_index, int units, int registers, bit [191:0] unit_ops, int cores);
      core = core_index;
      num_units = units;
      num_regs = registers;
      for (int unit = 0; unit < MAX_UNITS; unit++)
        ops[unit] = (unit < units) ? unit_mix(unit_ops, cores, units, core_index, unit) : 3'b000;
    endfunction

    function bit is_lsu(int unit);
      return unit >= num_units - 2;
    endfunction

    function bit capable(int unit, int cls);
      if (unit >= num_units) return 0;
      case (cls)
        CLASS_NOP: return 1;
        CLASS_ALU: return ops[unit][OPS_ALU];
        CLASS_SHIFT: return ops[unit][OPS_SHIFT];
        CLASS_MAC: return ops[unit][OPS_MAC];
        CLASS_MEM: return is_lsu(unit);
        CLASS_CTRL: return unit == 0;
        default: return 1;
      endcase
    endfunction

    // scarce slots are taken last
    function int scarcity(int unit);
      return int'(ops[unit][OPS_SHIFT]) + int'(ops[unit][OPS_MAC]) + 2 * int'(is_lsu(unit)) + 2 * int'(unit == 0);
    endfunction

    function int units_with(int cls);
      int count;
      count = 0;
      for (int unit = 0; unit < num_units; unit++) if (capable(unit, cls)) count++;
      return count;
    endfunction

    function int nth_unit_with(int cls, int nth);
      int count;
      count = 0;
      for (int unit = 0; unit < num_units; unit++) begin
        if (capable(unit, cls)) begin
          if (count == nth) return unit;
          count++;
        end
      end
      return -1;
    endfunction
  endclass

  // a program under construction, bundle by bundle
  class pg_program;
    pg_core_view view;
    bundle_t bundles[$];
    bit [7:0] used[$];
    string labels[int];
    int open_bundle = -1;

    function new(pg_core_view core_view);
      view = core_view;
    endfunction

    function int size();
      return bundles.size();
    endfunction

    function int new_bundle();
      bundles.push_back('0);
      used.push_back('0);
      return bundles.size() - 1;
    endfunction

    function void mark(string label);
      labels[bundles.size()] = label;
    endfunction

    // place in a given slot, without any rule check
    function void put(int index, int slot, slot_t op);
      while (bundles.size() <= index) void'(new_bundle());
      bundles[index] = bundle_set(bundles[index], slot, op);
      used[index][slot] = 1'b1;
    endfunction

    function int free_slot(int index, slot_t op, int preferred);
      int best;
      if (preferred >= 0) begin
        if (preferred < view.num_units && !used[index][preferred] && view.capable(preferred, f_class(op)))
          return preferred;
      end
      best = -1;
      for (int unit = 0; unit < view.num_units; unit++) begin
        if (!used[index][unit] && view.capable(unit, f_class(op))) begin
          if (best < 0 || view.scarcity(unit) < view.scarcity(best)) best = unit;
        end
      end
      return best;
    endfunction

    // place in a free slot that can run it, the preferred one first; -1 when none is left
    function int place(int index, slot_t op, int preferred = -1);
      int slot;
      while (bundles.size() <= index) void'(new_bundle());
      slot = free_slot(index, op, preferred);
      if (slot >= 0) put(index, slot, op);
      return slot;
    endfunction

    function bit try_add(slot_t ops[$]);
      int index;
      int order[$];
      index = new_bundle();
      // most constrained operation first
      for (int count = 0; count <= MAX_UNITS + 1; count++)
        foreach (ops[entry]) begin
          int units;
          units = (f_class(ops[entry]) == CLASS_NOP) ? MAX_UNITS + 1 : view.units_with(f_class(ops[entry]));
          if (units == count) order.push_back(entry);
        end
      foreach (order[entry]) begin
        if (f_class(ops[order[entry]]) == CLASS_NOP) continue;
        if (place(index, ops[order[entry]]) < 0) begin
          void'(bundles.pop_back());
          void'(used.pop_back());
          return 0;
        end
      end
      return 1;
    endfunction

    // appends an operation as if the listing ran one operation at a time: it joins the last
    // bundle only when that bundle has a legal free slot and writes nothing the operation
    // reads or writes
    function int pack(slot_t op);
      int index;
      int reads[$];
      int writes[$];
      bit blocked;
      if (f_class(op) == CLASS_CTRL) $fatal(1, "control operations are placed explicitly");
      op_resources(op, reads, writes);
      index = bundles.size() - 1;
      blocked = (index < 0) || (index != open_bundle);
      if (!blocked) begin
        for (int slot = 0; slot < view.num_units; slot++) begin
          int other_reads[$];
          int other_writes[$];
          if (!used[index][slot]) continue;
          op_resources(bundle_get(bundles[index], slot), other_reads, other_writes);
          foreach (other_writes[w]) begin
            foreach (reads[r]) if (reads[r] == other_writes[w]) blocked = 1;
            foreach (writes[r]) if (writes[r] == other_writes[w]) blocked = 1;
          end
        end
      end
      if (!blocked && free_slot(index, op, -1) >= 0) begin
        void'(place(index, op));
        return index;
      end
      open_bundle = add1(op);
      return open_bundle;
    endfunction

    // the next packed operation starts a new bundle
    function void seal();
      open_bundle = -1;
    endfunction

    // one new bundle holding all of ops; a bundle that cannot hold them is a test bug
    function int add(slot_t ops[$]);
      if (!try_add(ops)) begin
        string text;
        text = "";
        foreach (ops[entry]) text = {text, disasm(ops[entry]), "; "};
        $fatal(1, "core %0d: no legal placement for bundle %0d: %s", view.core, bundles.size(), text);
      end
      return bundles.size() - 1;
    endfunction

    function int add1(slot_t op);
      slot_t ops[$];
      ops.push_back(op);
      return add(ops);
    endfunction

    function int add2(slot_t first, slot_t second);
      slot_t ops[$];
      ops.push_back(first);
      ops.push_back(second);
      return add(ops);
    endfunction

    function void nops(int count);
      repeat (count) void'(new_bundle());
    endfunction

    // boot self-test leaves registers, predicates and accumulators unspecified, so every
    // program that reads one it has not written starts by clearing all of them
    function void init_state();
      slot_t ops[$];
      void'(add1(enc_movi(0, 0)));
      for (int r = 1; r < view.num_regs; r++) begin
        ops.push_back(enc_movi(r, 0));
        if (ops.size() == view.num_units || r == view.num_regs - 1) begin
          void'(add(ops));
          ops.delete();
        end
      end
      for (int p = 1; p < 8; p++) begin
        ops.push_back(enc_cmpi(COND_NE, p, 0, 0));
        if (ops.size() == view.num_units || p == 7) begin
          void'(add(ops));
          ops.delete();
        end
      end
      for (int a = 0; a < 4; a++) void'(add1(enc_accwr(a, 0)));
    endfunction

    // halt, then two empty bundles so nothing past the end is fetched as code
    function void finish();
      void'(add1(enc_halt()));
      nops(2);
    endfunction

    // loads a 32-bit constant with MOVI and MOVHI in two bundles
    function void load_constant(int rd, bit [31:0] value);
      void'(add1(enc_movi(rd, int'(value[15:0]))));
      void'(add1(enc_movhi(rd, int'(value[31:16]))));
    endfunction

    function void load_constants(int rd[$], bit [31:0] value[$]);
      slot_t low[$];
      slot_t high[$];
      foreach (rd[entry]) begin
        low.push_back(enc_movi(rd[entry], int'(value[entry][15:0])));
        high.push_back(enc_movhi(rd[entry], int'(value[entry][31:16])));
        if (low.size() == view.num_units || entry == rd.size() - 1) begin
          void'(add(low));
          void'(add(high));
          low.delete();
          high.delete();
        end
      end
    endfunction

    function bit [3:0] required_classes();
      bit [3:0] req;
      req = 4'b0001;
      foreach (bundles[index])
        for (int slot = 0; slot < view.num_units; slot++) begin
          case (f_class(bundle_get(bundles[index], slot)))
            CLASS_SHIFT: req[1] = 1'b1;
            CLASS_MAC: req[2] = 1'b1;
            CLASS_MEM: req[3] = 1'b1;
            default: ;
          endcase
        end
      return req;
    endfunction

    function void print(string title);
      $display("%s: core %0d, %0d bundles", title, view.core, bundles.size());
      foreach (bundles[index])
        $display("  %4d  %s%s", index, disasm_bundle(bundles[index], view.num_units),
                 labels.exists(index) ? {"    ; ", labels[index]} : "");
    endfunction
  endclass

  // what one task brings: its program and data images
  class pg_task_image;
    int core;
    bundle_t bundles[$];
    bit [31:0] data[$];
    int data_dst;
    int entry;
    bit [3:0] req;

    function new(int core_index);
      core = core_index;
      data_dst = DATA_DST;
      entry = 0;
      req = 4'b0001;
    endfunction

    function void take(pg_program prog);
      bundles = prog.bundles;
      req = prog.required_classes();
      if (data.size() > 0) req[3] = 1'b1;
    endfunction

    // the data image length is a multiple of 16 bytes
    function void pad_data();
      while (data.size() % 4 != 0) data.push_back('0);
    endfunction
  endclass

  // random legal programs: every legality rule and the core's operator mix are kept
  class pg_random_program;
    pg_core_view view;
    pg_rng rng;
    pg_program prog;
    int body_bundles;
    int loops_placed;
    int branches_placed;

    // a small register pool makes most operands forwarded, and narrow memory makes the
    // loads and stores of a bundle meet one word; both off by default
    int register_pool;
    bit narrow_memory;
    bit control_ops;

    // r0 data area, r1 store area, r2 external scratch; random operations never write them
    localparam int BASE_DATA = 0;
    localparam int BASE_STORE = 1;
    localparam int BASE_EXT = 2;
    localparam int FIRST_DATA_REG = 4;

    function new(pg_core_view core_view, int unsigned seed, int bundles);
      view = core_view;
      rng = new(seed);
      body_bundles = bundles;
      prog = new(core_view);
      loops_placed = 0;
      branches_placed = 0;
      register_pool = 0;
      narrow_memory = 0;
      control_ops = 1;
    endfunction

    function int random_register();
      if (register_pool > 0) return rng.range(FIRST_DATA_REG, FIRST_DATA_REG + register_pool - 1);
      return rng.range(FIRST_DATA_REG, view.num_regs - 1);
    endfunction

    function int source_register();
      // bases are read now and then as plain operands
      if (rng.percent(10)) return rng.range(0, FIRST_DATA_REG - 1);
      return random_register();
    endfunction

    function int random_imm10();
      return rng.range(-512, 511);
    endfunction

    function slot_t alu_op(int rd, int pd);
      int choice;
      choice = rng.below(18);
      case (choice)
        0, 1, 2, 3, 4, 5, 6, 7, 8, 9:
          return enc_alu_rr(choice, rd, source_register(), source_register());
        10: return enc_mov(rd, source_register());
        11: return enc_mfsr(rd, rng.range(0, 3));
        12: return enc_addi(rd, source_register(), random_imm10());
        13: return rng.percent(50) ? enc_andi(rd, source_register(), random_imm10()) :
                   enc_ori(rd, source_register(), random_imm10());
        14: return enc_movi(rd, rng.range(-32768, 32767));
        15: return enc_movhi(rd, rng.range(0, 65535));
        16: return enc_cmp(rng.range(0, 5), pd, source_register(), source_register());
        default: return enc_cmpi(rng.range(0, 5), pd, source_register(), random_imm10());
      endcase
    endfunction

    function slot_t shift_op(int rd);
      int choice;
      choice = rng.below(3);
      case (choice)
        0: return enc_raw(CLASS_SHIFT, SHIFT_RR, rd, source_register(), source_register(), rng.range(0, 4));
        1: return enc_shamt(CLASS_SHIFT, SHIFT_RI, rd, source_register(), rng.range(0, 31), rng.range(0, 4));
        default: return enc_sat(rd, source_register(), rng.range(0, 31));
      endcase
    endfunction

    function slot_t mac_op(int rd, int acc);
      int choice;
      choice = rng.below(6);
      case (choice)
        0: return enc_mul(rd, source_register(), source_register(), rng.range(0, 7));
        1: return enc_mac(acc, source_register(), source_register(), rng.range(0, 7));
        2: return enc_msu(acc, source_register(), source_register(), rng.range(0, 7));
        3: return enc_macz(acc, source_register(), source_register(), rng.range(0, 7));
        4: return enc_accrd(rd, rng.range(0, 3), rng.range(0, 31), rng.percent(50), rng.percent(50));
        default: return enc_accwr(acc, source_register());
      endcase
    endfunction

    function slot_t mem_op(int rd);
      int base;
      int offset;
      int op;
      int draw;
      draw = rng.below(100);
      if (draw < 10) begin
        base = BASE_EXT;
        offset = rng.range(0, 255);
      end else if (draw < 55) begin
        base = BASE_DATA;
        offset = rng.range(-64, DATA_BYTES < 511 ? DATA_BYTES : 511);
      end else begin
        base = BASE_STORE;
        offset = rng.range(-16, 255);
      end
      if (narrow_memory && base != BASE_EXT) offset = 4 * rng.range(0, 3) + ((rng.percent(25)) ? rng.range(0, 3) : 0);
      op = rng.range(0, 7);
      // stores never write the data image, so its loads stay comparable with memory alone
      if (base == BASE_DATA && op >= MEM_STW) base = BASE_STORE;
      if (op >= MEM_STW) return enc_imm10(CLASS_MEM, op, source_register(), base, offset);
      return enc_imm10(CLASS_MEM, op, rd, base, offset);
    endfunction

    // one bundle of random operations at the end of the program
    function void random_bundle(bit allow_control, int remaining);
      int index;
      bit [63:0] regs_taken;
      bit [7:0] preds_taken;
      bit [3:0] accs_taken;
      index = prog.new_bundle();
      regs_taken = '0;
      preds_taken = '0;
      accs_taken = '0;
      for (int unit = 0; unit < view.num_units; unit++) begin
        slot_t op;
        int rd;
        int pd;
        int acc;
        int draw;
        op = enc_nop();
        do rd = random_register(); while (regs_taken[rd]);
        do pd = rng.range(1, 7); while (preds_taken[pd]);
        do acc = rng.range(0, 3); while (accs_taken[acc] && accs_taken != 4'hF);
        draw = rng.below(100);
        if (unit == 0 && allow_control && draw < 8) begin
          op = control_op(index, remaining);
        end else if (draw < 20) begin
          op = enc_nop();
        end else if (view.is_lsu(unit) && draw < 55) begin
          op = mem_op(rd);
        end else if (view.capable(unit, CLASS_MAC) && draw < 70) begin
          op = mac_op(rd, acc);
          if ((f_op(op) != MAC_MUL && f_op(op) != MAC_ACCRD) && accs_taken[acc]) op = enc_mul(rd, rd, rd, 0);
        end else if (view.capable(unit, CLASS_SHIFT) && draw < 82) begin
          op = shift_op(rd);
        end else begin
          op = alu_op(rd, pd);
        end
        if (f_class(op) != CLASS_NOP && f_class(op) != CLASS_CTRL && rng.percent(20))
          op = with_pred(op, rng.range(0, 7), rng.percent(50));
        // book the destination
        case (f_class(op))
          CLASS_ALU:
            if (f_op(op) == ALU_CMP || f_op(op) == ALU_CMPI) preds_taken[f_pd(op)] = 1'b1;
            else regs_taken[f_rd(op)] = 1'b1;
          CLASS_SHIFT: regs_taken[f_rd(op)] = 1'b1;
          CLASS_MAC:
            if (f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD) regs_taken[f_rd(op)] = 1'b1;
            else accs_taken[f_acc(op)] = 1'b1;
          CLASS_MEM: if (f_op(op) <= MEM_LDBU) regs_taken[f_rd(op)] = 1'b1;
          default: ;
        endcase
        prog.put(index, unit, op);
      end
    endfunction

    // forward branches and counted loops only, so every program ends
    function slot_t control_op(int index, int remaining);
      int draw;
      draw = rng.below(100);
      if (draw < 60 && remaining > 4) begin
        branches_placed++;
        return with_pred(enc_br(rng.range(1, remaining < 10 ? remaining - 1 : 9)), rng.range(0, 7), rng.percent(50));
      end
      if (remaining > 8 && loops_placed < 4) begin
        int end_offset;
        loops_placed++;
        end_offset = rng.range(3, remaining - 2 < 10 ? remaining - 2 : 10);
        return enc_loop(rng.below(2), rng.range(0, 3), end_offset);
      end
      return enc_nop();
    endfunction

    // base registers, then random values in every data_reg_step-th data register
    function void begin_program(int core_index, int data_reg_step);
      int regs[$];
      bit [31:0] values[$];
      prog.init_state();
      regs.push_back(BASE_DATA);
      values.push_back(DATA_DST);
      regs.push_back(BASE_STORE);
      values.push_back(STORE_AREA);
      regs.push_back(BASE_EXT);
      values.push_back(SCRATCH_AREA + SCRATCH_STRIDE * core_index);
      for (int r = FIRST_DATA_REG; r < view.num_regs; r += data_reg_step) begin
        regs.push_back(r);
        values.push_back(rng.next());
      end
      prog.load_constants(regs, values);
    endfunction

    function pg_program generate_program(int core_index);
      begin_program(core_index, 3);
      for (int count = 0; count < body_bundles; count++) random_bundle(control_ops, body_bundles - count);
      prog.finish();
      return prog;
    endfunction
  endclass

  // MAC-heavy random programs: most slots accumulate, mostly into one accumulator at a time so
  // that chains run across bundles and units, and the two load-store units often carry a
  // MAC-class operation beside a memory operation of the other one
  class pg_mac_program extends pg_random_program;
    int chain_acc;
    // share of loads followed on their unit by a MUL or ACCRD, which the multi-cycle rule holds
    int load_follow_percent;
    int lsu_mac_mem_bundles;
    int load_then_write_bundles;
    bit [7:0] last_loads;

    function new(pg_core_view core_view, int unsigned seed, int bundles);
      super.new(core_view, seed, bundles);
      chain_acc = 0;
      load_follow_percent = 0;
      lsu_mac_mem_bundles = 0;
      load_then_write_bundles = 0;
      last_loads = '0;
    endfunction

    // accumulates take the chain accumulator when it is still free in the bundle
    function int pick_acc(bit [3:0] accs_taken);
      int acc;
      if (!accs_taken[chain_acc] && rng.percent(60)) return chain_acc;
      do acc = rng.range(0, 3); while (accs_taken[acc] && accs_taken != 4'hF);
      return acc;
    endfunction

    function slot_t heavy_mac_op(int rd, bit [3:0] accs_taken);
      int acc;
      int draw;
      acc = pick_acc(accs_taken);
      draw = rng.below(100);
      if (accs_taken[acc] || draw < 12) return enc_mul(rd, source_register(), source_register(), rng.range(0, 7));
      if (draw < 45) return enc_mac(acc, source_register(), source_register(), rng.range(0, 7));
      if (draw < 65) return enc_msu(acc, source_register(), source_register(), rng.range(0, 7));
      if (draw < 75) return enc_macz(acc, source_register(), source_register(), rng.range(0, 7));
      if (draw < 93) return enc_accrd(rd, rng.range(0, 3), rng.range(0, 31), rng.percent(50), rng.percent(50));
      return enc_accwr(acc, source_register());
    endfunction

    // what each load-store unit gets: 0 memory, 1 MAC class, 2 ALU, 3 NOP, by cumulative share
    function void lsu_plan(output int low, output int high);
      int bounds[8] = '{30, 60, 70, 80, 85, 90, 95, 100};
      int lows[8] = '{1, 0, 1, 0, 0, 3, 2, 3};
      int highs[8] = '{0, 1, 1, 0, 3, 1, 0, 3};
      int draw;
      draw = rng.below(100);
      low = 3;
      high = 3;
      foreach (bounds[i]) begin
        if (draw < bounds[i]) begin
          low = lows[i];
          high = highs[i];
          break;
        end
      end
    endfunction

    function void mac_bundle(bit allow_control, int remaining);
      int index;
      int low_plan;
      int high_plan;
      bit [63:0] regs_taken;
      bit [7:0] preds_taken;
      bit [3:0] accs_taken;
      bit [7:0] loads;
      bit lsu_mac;
      bit lsu_mem;
      bit load_then_write;
      index = prog.new_bundle();
      regs_taken = '0;
      preds_taken = '0;
      accs_taken = '0;
      loads = '0;
      lsu_mac = 0;
      lsu_mem = 0;
      load_then_write = 0;
      lsu_plan(low_plan, high_plan);
      if (rng.percent(30)) chain_acc = (chain_acc + 1) % 4;
      for (int unit = 0; unit < view.num_units; unit++) begin
        slot_t op;
        int rd;
        int pd;
        int draw;
        int plan;
        do rd = random_register(); while (regs_taken[rd]);
        do pd = rng.range(1, 7); while (preds_taken[pd]);
        draw = rng.below(100);
        plan = -1;
        if (view.is_lsu(unit)) plan = (unit == view.num_units - 2) ? low_plan : high_plan;
        if (plan >= 0 && last_loads[unit] && load_follow_percent > 0 && view.capable(unit, CLASS_MAC) &&
            rng.percent(load_follow_percent)) begin
          op = rng.percent(50) ? enc_mul(rd, source_register(), source_register(), rng.range(0, 7)) :
              enc_accrd(rd, rng.range(0, 3), rng.range(0, 31), rng.percent(50), rng.percent(50));
        end else if (plan == 0) begin
          op = mem_op(rd);
        end else if (plan == 1 && view.capable(unit, CLASS_MAC)) begin
          op = heavy_mac_op(rd, accs_taken);
        end else if (plan == 3) begin
          // at two units unit 0 is a load-store unit, so control takes its idle slots
          op = (unit == 0 && allow_control) ? control_op(index, remaining) : enc_nop();
        end else if (plan >= 0) begin
          op = alu_op(rd, pd);
        end else if (unit == 0 && allow_control && draw < 6) begin
          op = control_op(index, remaining);
        end else if (draw < 10) begin
          op = enc_nop();
        end else if (view.capable(unit, CLASS_MAC) && draw < 75) begin
          op = heavy_mac_op(rd, accs_taken);
        end else if (view.capable(unit, CLASS_SHIFT) && draw < 85) begin
          op = shift_op(rd);
        end else begin
          op = alu_op(rd, pd);
        end
        if (f_class(op) != CLASS_NOP && f_class(op) != CLASS_CTRL && rng.percent(15))
          op = with_pred(op, rng.range(0, 7), rng.percent(50));
        case (f_class(op))
          CLASS_ALU:
            if (f_op(op) == ALU_CMP || f_op(op) == ALU_CMPI) preds_taken[f_pd(op)] = 1'b1;
            else regs_taken[f_rd(op)] = 1'b1;
          CLASS_SHIFT: regs_taken[f_rd(op)] = 1'b1;
          CLASS_MAC: begin
            if (f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD) begin
              regs_taken[f_rd(op)] = 1'b1;
              if (last_loads[unit]) load_then_write = 1;
            end else begin
              accs_taken[f_acc(op)] = 1'b1;
            end
            if (view.is_lsu(unit)) lsu_mac = 1;
          end
          CLASS_MEM: begin
            if (f_op(op) <= MEM_LDBU) begin
              regs_taken[f_rd(op)] = 1'b1;
              loads[unit] = 1'b1;
            end
            lsu_mem = 1;
          end
          default: ;
        endcase
        prog.put(index, unit, op);
      end
      last_loads = loads;
      if (lsu_mac && lsu_mem) lsu_mac_mem_bundles++;
      if (load_then_write) load_then_write_bundles++;
    endfunction

    function pg_program generate_mac_program(int core_index);
      begin_program(core_index, 2);
      for (int count = 0; count < body_bundles; count++) mac_bundle(control_ops, body_bundles - count);
      prog.finish();
      return prog;
    endfunction
  endclass

  // fault-map elements
  localparam int FAULT_OPERATOR = 0;
  localparam int FAULT_MUX = 1;
  localparam int FAULT_PATH = 2;

  // MAC nets a MAC fault is forced onto, as the fault plant names them
  localparam int MAC_NETS_PRODUCT = 1;
  localparam int MAC_NETS_ACCUMULATE = 2;
  localparam int MAC_NETS_BOTH = 3;

  // unit is the operator's unit, the mux's unit or the consumer; index the operator or the operand
  typedef struct {
    int kind;
    int unit;
    int index;
    int producer;
    int path;
    bit [39:0] mask;
    bit [39:0] value;
    int mac_nets;
  } fault_t;

  // one core's fault set: the map in register layout and the stuck bits behind each marked element
  class pg_fault_set;
    pg_core_view view;
    fault_t faults[$];
    bit [31:0] fmap_op;
    bit [31:0] fmap_mux;
    bit [31:0] fmap_path[MAX_UNITS];

    function new(pg_core_view core_view);
      view = core_view;
      fmap_op = '0;
      fmap_mux = '0;
      foreach (fmap_path[consumer]) fmap_path[consumer] = '0;
    endfunction

    function bit empty();
      return faults.size() == 0;
    endfunction

    function bit operator_faulty(int unit, int operator_index);
      return fmap_op[3*unit+operator_index];
    endfunction

    function bit mux_faulty(int unit, int operand);
      return fmap_mux[2*unit+operand];
    endfunction

    function bit path_faulty(int consumer, int operand, int producer, int path);
      return fmap_path[consumer][16*operand+2*producer+path];
    endfunction

    function void add_operator(int unit, int operator_index, bit [39:0] mask = '1, bit [39:0] value = '0,
                               int mac_nets = MAC_NETS_BOTH);
      if (!view.ops[unit][operator_index]) $fatal(1, "unit %0d has no operator %0d to fault", unit, operator_index);
      fmap_op[3*unit+operator_index] = 1'b1;
      faults.push_back('{FAULT_OPERATOR, unit, operator_index, 0, 0, mask, value, mac_nets});
    endfunction

    function void add_mux(int unit, int operand, bit [31:0] mask = '1, bit [31:0] value = '0);
      fmap_mux[2*unit+operand] = 1'b1;
      faults.push_back('{FAULT_MUX, unit, operand, 0, 0, {8'h0, mask}, {8'h0, value}, 0});
    endfunction

    function void add_path(int consumer, int operand, int producer, int path, bit [31:0] mask = '1,
                           bit [31:0] value = '0);
      fmap_path[consumer][16*operand+2*producer+path] = 1'b1;
      faults.push_back('{FAULT_PATH, consumer, operand, producer, path, {8'h0, mask}, {8'h0, value}, 0});
    endfunction

    // a healthy operator and two healthy read-port muxes on one unit; MEM on a load-store unit
    function bit class_healthy(int cls);
      for (int unit = 0; unit < view.num_units; unit++) begin
        if (mux_faulty(unit, 0) || mux_faulty(unit, 1)) continue;
        case (cls)
          CLASS_ALU: if (view.ops[unit][OPS_ALU] && !operator_faulty(unit, OPS_ALU)) return 1'b1;
          CLASS_SHIFT: if (view.ops[unit][OPS_SHIFT] && !operator_faulty(unit, OPS_SHIFT)) return 1'b1;
          CLASS_MAC: if (view.ops[unit][OPS_MAC] && !operator_faulty(unit, OPS_MAC)) return 1'b1;
          CLASS_MEM: if (view.is_lsu(unit)) return 1'b1;
          default: return 1'b1;
        endcase
      end
      return 1'b0;
    endfunction

    // every class of the REQ word has a healthy unit
    function bit repairable(bit [3:0] req);
      if (req[`PG_REQ_ALU] && !class_healthy(CLASS_ALU)) return 1'b0;
      if (req[`PG_REQ_SHIFT] && !class_healthy(CLASS_SHIFT)) return 1'b0;
      if (req[`PG_REQ_MAC] && !class_healthy(CLASS_MAC)) return 1'b0;
      if (req[`PG_REQ_MEM] && !class_healthy(CLASS_MEM)) return 1'b0;
      return 1'b1;
    endfunction

    // DEFECT[3:0] as the register block derives it
    function bit [3:0] healthy_classes();
      return {class_healthy(CLASS_MEM), class_healthy(CLASS_MAC), class_healthy(CLASS_SHIFT),
              class_healthy(CLASS_ALU)};
    endfunction

    // stuck bits: whole net at 0 or 1, one bit, or a random pattern
    static function void random_stuck(pg_rng rng, int width, output bit [39:0] mask, output bit [39:0] value);
      bit [39:0] full;
      full = (width == 40) ? 40'hFF_FFFF_FFFF : 40'h00_FFFF_FFFF;
      case (rng.below(4))
        0: begin
          mask = full;
          value = rng.percent(50) ? full : '0;
        end
        1: begin
          mask = 40'h1 << rng.below(width);
          value = rng.percent(50) ? mask : '0;
        end
        2: begin
          mask = 40'h1 << rng.below(4);
          value = rng.percent(50) ? mask : '0;
        end
        default: begin
          mask = {rng.next(), rng.next()} & full;
          if (mask == 0) mask = 40'h1;
          value = {rng.next(), rng.next()} & mask;
        end
      endcase
    endfunction

    // adds faults one at a time, keeping only those that leave every class of req healthy
    function void add_random(pg_rng rng, int count, bit [3:0] req);
      int attempts;
      attempts = 0;
      while (count > 0 && attempts < 200) begin
        pg_fault_set trial;
        bit [39:0] mask;
        bit [39:0] value;
        int draw;
        attempts++;
        trial = copy();
        draw = rng.below(100);
        if (draw < 40) begin
          int unit;
          int operator_index;
          unit = rng.below(view.num_units);
          operator_index = rng.below(3);
          if (!view.ops[unit][operator_index] || operator_faulty(unit, operator_index)) continue;
          random_stuck(rng, (operator_index == OPS_MAC) ? 40 : 32, mask, value);
          trial.add_operator(unit, operator_index, mask, value, 1 + rng.below(3));
        end else if (draw < 65) begin
          int unit;
          int operand;
          unit = rng.below(view.num_units);
          operand = rng.below(2);
          if (mux_faulty(unit, operand)) continue;
          random_stuck(rng, 32, mask, value);
          trial.add_mux(unit, operand, mask[31:0], value[31:0]);
        end else begin
          int consumer;
          int operand;
          int producer;
          int path;
          consumer = rng.below(view.num_units);
          operand = rng.below(2);
          producer = rng.below(view.num_units);
          path = rng.below(2);
          if (path_faulty(consumer, operand, producer, path)) continue;
          random_stuck(rng, 32, mask, value);
          trial.add_path(consumer, operand, producer, path, mask[31:0], value[31:0]);
        end
        if (!trial.repairable(req)) continue;
        faults.push_back(trial.faults[$]);
        fmap_op = trial.fmap_op;
        fmap_mux = trial.fmap_mux;
        fmap_path = trial.fmap_path;
        count--;
      end
    endfunction

    function pg_fault_set copy();
      pg_fault_set other;
      other = new(view);
      other.faults = faults;
      other.fmap_op = fmap_op;
      other.fmap_mux = fmap_mux;
      other.fmap_path = fmap_path;
      return other;
    endfunction

    function string describe();
      string text;
      string names[3];
      names = '{"alu", "shift", "mac"};
      text = "";
      foreach (faults[index]) begin
        fault_t f;
        f = faults[index];
        case (f.kind)
          FAULT_OPERATOR:
            text = {text, $sformatf("%s u%0d", names[f.index], f.unit)};
          FAULT_MUX:
            text = {text, $sformatf("mux %s u%0d", f.index ? "b" : "a", f.unit)};
          default:
            text = {text, $sformatf("%s path u%0d->u%0d.%s", f.path ? "write-back" : "result", f.producer, f.unit,
                                    f.index ? "b" : "a")};
        endcase
        text = {text, $sformatf(" stuck 0x%0h/0x%0h; ", f.value, f.mask)};
      end
      return (text == "") ? "none" : text;
    endfunction
  endclass

endpackage
