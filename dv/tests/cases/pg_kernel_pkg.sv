package pg_kernel_pkg;

  import pg_isa_pkg::*;
  import pg_tb_pkg::*;
  import pg_test_pkg::*;

  // operation kinds shared by the kernels
  localparam int K_LOAD = 0;
  localparam int K_STORE = 1;
  localparam int K_MAC = 2;
  localparam int K_ACCRD = 3;
  localparam int K_ALU = 4;
  localparam int K_SHIFT = 5;
  localparam int K_POINTER = 6;

  // one operation of a loop iteration: issue time from the iteration's start, unit, and what the
  // kernel's encoder needs to build it
  typedef struct {
    int time_offset;
    int unit;
    int kind;
    int arg;
  } kernel_op_t;

  // a software-pipelined loop: every iteration issues the same operations at the same offsets,
  // one iteration every ii bundles. Registers that live longer than ii rotate over `unroll`
  // copies, so the loop body holds unroll * ii bundles.
  virtual class pg_kernel_loop;
    string name;
    int ii;
    int unroll;
    int iterations;
    kernel_op_t ops[$];
    string bound;

    // pointer registers, their step per iteration and the time of their increment
    int pointer_reg[$];
    int pointer_step[$];
    bit [31:0] pointer_base[$];
    int pointer_time[$];

    function void add_op(int time_offset, int unit, int kind, int arg);
      kernel_op_t op;
      op.time_offset = time_offset;
      op.unit = unit;
      op.kind = kind;
      op.arg = arg;
      ops.push_back(op);
    endfunction

    function int add_pointer(int pointer_register, bit [31:0] base, int step, int time_offset, int unit);
      pointer_reg.push_back(pointer_register);
      pointer_base.push_back(base);
      pointer_step.push_back(step);
      pointer_time.push_back(time_offset);
      add_op(time_offset, unit, K_POINTER, pointer_reg.size() - 1);
      return pointer_reg.size() - 1;
    endfunction

    // the earliest offset becomes time 0
    function void normalize();
      int low;
      low = ops[0].time_offset;
      foreach (ops[index]) if (ops[index].time_offset < low) low = ops[index].time_offset;
      foreach (ops[index]) ops[index].time_offset -= low;
      foreach (pointer_time[index]) pointer_time[index] -= low;
    endfunction

    function int last_time();
      int high;
      high = 0;
      foreach (ops[index]) if (ops[index].time_offset > high) high = ops[index].time_offset;
      return high;
    endfunction

    // pointer value seen by a bundle at abs_time: increments of earlier bundles only
    function bit [31:0] pointer_value(int pointer, int abs_time);
      int count;
      count = 0;
      for (int iteration = 0; iteration < iterations; iteration++)
        if (iteration * ii + pointer_time[pointer] < abs_time) count++;
      return pointer_base[pointer] + 32'(pointer_step[pointer] * count);
    endfunction

    // immediate that reaches address through the pointer at abs_time
    function int offset(int pointer, bit [31:0] address, int abs_time);
      int value;
      value = int'(address - pointer_value(pointer, abs_time));
      if (value < -512 || value > 511) $fatal(1, "%s: offset %0d out of the immediate range", name, value);
      return value;
    endfunction

    function slot_t pointer_op(int pointer);
      return enc_addi(pointer_reg[pointer], pointer_reg[pointer], pointer_step[pointer]);
    endfunction

    pure virtual function slot_t encode(int index, int iteration, int abs_time);
  endclass

  // where a loop landed in the program, for the performance report
  typedef struct {
    string name;
    int first;
    int body_start;
    int body_bundles;
    int count;
    int ops_per_class[6];
    int slots;
    int full;
    int last;
    string bound;
  } loop_report_t;

  // emits software-pipelined loops into a program: prologue, zero-overhead loop, epilogue
  class pg_kernel_builder;
    pg_program prog;
    int num_units;
    loop_report_t loops[$];

    function new(pg_program target);
      prog = target;
      num_units = target.view.num_units;
    endfunction

    function bit slot_free(bundle_t bundle, int unit);
      return bundle_get(bundle, unit) == enc_nop();
    endfunction

    // registers written and read by one bundle, loads counting as writes of their bundle
    function void bundle_resources(bundle_t bundle, ref bit [63:0] reads, ref bit [63:0] writes);
      reads = '0;
      writes = '0;
      for (int unit = 0; unit < num_units; unit++) begin
        int op_reads[$];
        int op_writes[$];
        op_resources(bundle_get(bundle, unit), op_reads, op_writes);
        foreach (op_reads[index]) if (op_reads[index] < 64) reads[op_reads[index]] = 1'b1;
        foreach (op_writes[index]) if (op_writes[index] < 64) writes[op_writes[index]] = 1'b1;
      end
    endfunction

    function void emit(pg_kernel_loop loop);
      bundle_t flat[$];
      int span;
      int steady_first;
      int steady_last;
      int body;
      int start;
      int count;
      int loop_at;
      loop_report_t report;

      loop.normalize();
      span = (loop.iterations - 1) * loop.ii + loop.last_time() + 1;
      for (int abs_time = 0; abs_time < span; abs_time++) flat.push_back(bundle_nop());
      foreach (loop.ops[index]) begin
        for (int iteration = 0; iteration < loop.iterations; iteration++) begin
          int abs_time;
          abs_time = iteration * loop.ii + loop.ops[index].time_offset;
          if (!slot_free(flat[abs_time], loop.ops[index].unit))
            $fatal(1, "%s: two operations on unit %0d at time %0d", loop.name, loop.ops[index].unit, abs_time);
          flat[abs_time] = bundle_set(flat[abs_time], loop.ops[index].unit, loop.encode(index, iteration, abs_time));
        end
      end

      // steady state: every operation of the bundle belongs to a valid iteration
      steady_first = loop.last_time();
      steady_last = loop.iterations * loop.ii - 1;
      body = loop.unroll * loop.ii;

      // the loop body starts where its first two bundles read nothing the three before write
      start = -1;
      for (int phase = 0; phase < body && start < 0; phase++) begin
        int candidate;
        bit [63:0] reads;
        bit [63:0] writes;
        bit [63:0] early_reads;
        bit [63:0] late_writes;
        candidate = steady_first + phase;
        if (candidate < 3) continue;
        early_reads = '0;
        late_writes = '0;
        for (int offset = 0; offset < 2; offset++) begin
          bundle_resources(flat[candidate+offset], reads, writes);
          early_reads |= reads;
        end
        for (int offset = 1; offset <= 3; offset++) begin
          bundle_resources(flat[candidate-offset], reads, writes);
          late_writes |= writes;
        end
        if ((early_reads & late_writes) == 0) start = candidate;
      end

      if (start < 0) begin
        for (int phase = 0; phase < body; phase++) begin
          bit [63:0] reads;
          bit [63:0] writes;
          bit [63:0] early_reads;
          bit [63:0] late_writes;
          early_reads = '0;
          late_writes = '0;
          for (int offset = 0; offset < 2; offset++) begin
            bundle_resources(flat[steady_first+phase+offset], reads, writes);
            early_reads |= reads;
          end
          for (int offset = 1; offset <= 3; offset++) begin
            bundle_resources(flat[steady_first+phase-offset], reads, writes);
            late_writes |= writes;
          end
          $display("%s: start at time %0d reads registers 0x%016h written in the three bundles before", loop.name,
                   steady_first + phase, early_reads & late_writes);
        end
        $fatal(1, "%s: no loop start keeps the program convention", loop.name);
      end

      count = (steady_last - start + 1) / body;
      if (count < 2) $fatal(1, "%s: %0d loop passes, too few iterations", loop.name, count);
      for (int abs_time = start + body; abs_time < start + count * body; abs_time++)
        if (flat[abs_time] !== flat[abs_time-body])
          $fatal(1, "%s: bundle %0d differs from one loop body earlier", loop.name, abs_time);

      // prologue, with the loop set-up three bundles ahead of the body
      report.first = prog.size();
      for (int abs_time = 0; abs_time < start - 2; abs_time++) void'(append(flat[abs_time]));
      if (slot_free(flat[start-3], 0) && start - 3 >= 0) begin
        loop_at = prog.size() - 1;
      end else begin
        loop_at = append(bundle_nop());
      end
      void'(append(flat[start-2]));
      void'(append(flat[start-1]));
      report.body_start = prog.size();
      for (int abs_time = start; abs_time < start + body; abs_time++) void'(append(flat[abs_time]));
      prog.put(loop_at, 0, enc_loop(0, count, prog.size() - 1 - loop_at));
      for (int abs_time = start + count * body; abs_time < span; abs_time++) void'(append(flat[abs_time]));
      report.last = prog.size() - 1;
      prog.seal();

      report.name = loop.name;
      report.body_bundles = body;
      report.count = count;
      report.bound = loop.bound;
      report.slots = body * num_units;
      for (int op_class = 0; op_class < 6; op_class++) report.ops_per_class[op_class] = 0;
      report.full = 0;
      for (int index = report.body_start; index < report.body_start + body; index++) begin
        int used;
        used = 0;
        for (int unit = 0; unit < num_units; unit++) begin
          int op_class;
          op_class = f_class(bundle_get(prog.bundles[index], unit));
          if (op_class < 6) report.ops_per_class[op_class]++;
          if (op_class != CLASS_NOP) used++;
        end
        if (used == num_units) report.full++;
      end
      loops.push_back(report);
    endfunction

    function int append(bundle_t bundle);
      int index;
      index = prog.new_bundle();
      for (int unit = 0; unit < num_units; unit++)
        if (!slot_free(bundle, unit)) prog.put(index, unit, bundle_get(bundle, unit));
      return index;
    endfunction

    // straight-line set-up: each operation in the first bundle after everything it depends on,
    // with the latencies of the instruction set
    function void setup_ops(slot_t ops[$]);
      int ready[64];
      int first;
      first = prog.size();
      for (int r = 0; r < 64; r++) ready[r] = first;
      foreach (ops[entry]) begin
        int reads[$];
        int writes[$];
        int earliest;
        int placed;
        op_resources(ops[entry], reads, writes);
        earliest = first;
        foreach (reads[index]) if (reads[index] < 64 && ready[reads[index]] > earliest) earliest = ready[reads[index]];
        placed = -1;
        for (int index = earliest; placed < 0; index++) begin
          while (prog.size() <= index) void'(prog.new_bundle());
          if (setup_fits(index, ops[entry])) begin
            void'(prog.place(index, ops[entry]));
            placed = index;
          end
        end
        foreach (writes[index])
          if (writes[index] < 64) ready[writes[index]] = placed + op_latency(ops[entry]);
      end
      prog.seal();
    endfunction

    // a load-store unit that loads cannot take a register-writing operation in the next bundle.
    // A set-up bundle keeps one slot free, so that the engine can move the operation of a faulty
    // operator there instead of leaving the bundle to split.
    function bit setup_fits(int index, slot_t op);
      int slot;
      slot = prog.free_slot(index, op, -1);
      if (slot < 0 || $countones(prog.used[index]) >= num_units - 1) return 0;
      if (index > 0 && prog.view.is_lsu(slot)) begin
        slot_t previous;
        previous = bundle_get(prog.bundles[index-1], slot);
        if (f_class(previous) == CLASS_MEM && f_op(previous) <= MEM_LDBU && f_class(op) != CLASS_MEM) return 0;
      end
      return 1;
    endfunction
  endclass

  function automatic int op_latency(slot_t op);
    case (f_class(op))
      CLASS_MEM: return 3;
      CLASS_MAC: return (f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD) ? 2 : 1;
      default: return 1;
    endcase
  endfunction

  // bundles the hardware would hold in decode when the program runs in address order with its
  // loops, by the latencies and the multi-cycle operation rule of the instruction set. The
  // kernels are scheduled so that this is zero.
  function automatic int static_waits(pg_program prog, int max_bundles = 100000);
    int ready[64];
    int load_unit_cycle[8];
    int cycle;
    int pc;
    int waits;
    int loop_end;
    int loop_start;
    int loop_count;
    int executed;

    for (int r = 0; r < 64; r++) ready[r] = 0;
    for (int unit = 0; unit < 8; unit++) load_unit_cycle[unit] = -10;
    cycle = 0;
    pc = 0;
    waits = 0;
    loop_end = -1;
    loop_start = -1;
    loop_count = 0;
    executed = 0;

    while (executed < max_bundles) begin
      bundle_t bundle;
      int need;
      bit halt;
      bundle = prog.bundles[pc];
      need = cycle;
      halt = 0;
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        int reads[$];
        int writes[$];
        op = bundle_get(bundle, unit);
        op_resources(op, reads, writes);
        foreach (reads[index]) if (reads[index] < 64 && ready[reads[index]] > need) need = ready[reads[index]];
        if (load_unit_cycle[unit] == cycle - 1 && writes.size() > 0 && writes[0] < 64 &&
            !(f_class(op) == CLASS_MEM && f_op(op) <= MEM_LDBU) && need < cycle + 1)
          need = cycle + 1;
      end
      waits += need - cycle;
      cycle = need;

      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        int reads[$];
        int writes[$];
        op = bundle_get(bundle, unit);
        op_resources(op, reads, writes);
        foreach (writes[index]) if (writes[index] < 64) ready[writes[index]] = cycle + op_latency(op);
        if (f_class(op) == CLASS_MEM && f_op(op) <= MEM_LDBU) load_unit_cycle[unit] = cycle;
        if (f_class(op) == CLASS_CTRL && f_op(op) == CTRL_HALT) halt = 1;
        if (f_class(op) == CLASS_CTRL && f_op(op) == CTRL_LOOP) begin
          loop_start = pc + 3;
          loop_end = pc + f_loop_end(op);
          loop_count = f_loop_count(op);
        end
      end

      executed++;
      cycle++;
      if (halt) break;
      if (pc == loop_end && loop_count > 1) begin
        loop_count--;
        pc = loop_start;
      end else begin
        if (pc == loop_end) loop_end = -1;
        pc++;
      end
    end
    return waits;
  endfunction

  // engine rules for one faulty operator, used for the report of the bundles that split
  typedef struct {
    int unit;
    int operator_index;
  } operator_fault_t;

  function automatic int class_operator(int op_class);
    case (op_class)
      CLASS_ALU: return OPS_ALU;
      CLASS_SHIFT: return OPS_SHIFT;
      CLASS_MAC: return OPS_MAC;
      default: return -1;
    endcase
  endfunction

  function automatic string operator_label(int operator_index);
    case (operator_index)
      OPS_ALU: return "ALU";
      OPS_SHIFT: return "SHIFT";
      default: return "MAC";
    endcase
  endfunction

  function automatic bit is_load(slot_t op);
    return f_class(op) == CLASS_MEM && f_op(op) <= MEM_LDBU;
  endfunction

  function automatic bit is_store(slot_t op);
    return f_class(op) == CLASS_MEM && f_op(op) >= MEM_STW;
  endfunction

  // an operation that writes a general register other than by a load
  function automatic bit writes_register(slot_t op);
    int reads[$];
    int writes[$];
    if (is_load(op)) return 0;
    op_resources(op, reads, writes);
    foreach (writes[index]) if (writes[index] < RES_PRED) return 1;
    return 0;
  endfunction

  // conditions 1 and 2 of the capability rule
  function automatic bit can_stay(pg_core_view view, slot_t op, int unit, operator_fault_t fault);
    int op_class;
    op_class = f_class(op);
    if (!view.capable(unit, op_class)) return 0;
    return !(unit == fault.unit && class_operator(op_class) == fault.operator_index);
  endfunction

  // conditions 1, 2 and 4, with loaded holding the load-store units that issued a load in the
  // bundle before
  function automatic bit can_move(pg_core_view view, slot_t op, int unit, operator_fault_t fault, bit [7:0] loaded);
    if (!can_stay(view, op, unit, fault)) return 0;
    return !(loaded[unit] && writes_register(op));
  endfunction

  // breadth-first search from the operation that cannot stay to a NOP or back to its unit,
  // nodes and edges in ascending unit order; 0 when the engine leaves the bundle marked
  function automatic bit rebind_bundle(pg_core_view view, ref bundle_t bundle, input operator_fault_t fault,
                                       input bit [7:0] loaded);
    bundle_t work;
    work = bundle;
    for (int round = 0; round < view.num_units; round++) begin
      int start;
      int parent[8];
      bit reached[8];
      int frontier[$];
      int sink;
      int node;
      bundle_t moved;
      start = -1;
      for (int unit = 0; unit < view.num_units && start < 0; unit++) begin
        slot_t op;
        op = bundle_get(work, unit);
        if (f_class(op) != CLASS_NOP && f_class(op) != CLASS_CTRL && !can_stay(view, op, unit, fault)) start = unit;
      end
      if (start < 0) begin
        bundle = work;
        return 1;
      end

      for (int unit = 0; unit < 8; unit++) reached[unit] = 0;
      frontier.delete();
      frontier.push_back(start);
      sink = -1;
      while (frontier.size() > 0 && sink < 0) begin
        int next[$];
        next.delete();
        foreach (frontier[index]) begin
          slot_t op;
          if (sink >= 0) break;
          op = bundle_get(work, frontier[index]);
          for (int unit = 0; unit < view.num_units && sink < 0; unit++) begin
            slot_t target;
            target = bundle_get(work, unit);
            if (unit == frontier[index] || f_class(target) == CLASS_CTRL) continue;
            if (unit != start && reached[unit]) continue;
            if (!can_move(view, op, unit, fault, loaded)) continue;
            if (is_store(op) && is_store(target)) continue;
            parent[unit] = frontier[index];
            if (unit == start || f_class(target) == CLASS_NOP) begin
              sink = unit;
            end else begin
              reached[unit] = 1;
              next.push_back(unit);
            end
          end
        end
        frontier = next;
      end
      if (sink < 0) return 0;

      // every operation on the path moves one step along it
      moved = work;
      node = sink;
      do begin
        moved = bundle_set(moved, node, bundle_get(work, parent[node]));
        node = parent[node];
      end while (node != start);
      if (sink != start) moved = bundle_set(moved, start, enc_nop());
      work = moved;
    end
    return 0;
  endfunction

  // bundles that the engine leaves marked under one fault, in address order as the engine
  // walks them. At the first bundle of a loop body both load-store units count as loaded.
  function automatic void marked_bundles(pg_program prog, operator_fault_t fault, ref int marked[$]);
    bit [7:0] loaded;
    bit body_first[int];
    marked.delete();
    foreach (prog.bundles[index]) begin
      slot_t control;
      control = bundle_get(prog.bundles[index], 0);
      if (f_class(control) == CLASS_CTRL && (f_op(control) == CTRL_LOOP || f_op(control) == CTRL_LOOPR))
        body_first[index+3] = 1;
    end
    loaded = '0;
    foreach (prog.bundles[index]) begin
      bundle_t bundle;
      bundle = prog.bundles[index];
      if (body_first.exists(index))
        for (int unit = 0; unit < prog.view.num_units; unit++) if (prog.view.is_lsu(unit)) loaded[unit] = 1;
      if (!rebind_bundle(prog.view, bundle, fault, loaded)) marked.push_back(index);
      loaded = '0;
      for (int unit = 0; unit < prog.view.num_units; unit++) if (is_load(bundle_get(bundle, unit))) loaded[unit] = 1;
    end
  endfunction

  // every operator whose class has another unit with that operator
  function automatic void twin_faults(pg_core_view view, ref operator_fault_t faults[$]);
    faults.delete();
    for (int operator_index = 0; operator_index < 3; operator_index++) begin
      int units;
      units = 0;
      for (int unit = 0; unit < view.num_units; unit++) units += int'(view.ops[unit][operator_index]);
      if (units < 2) continue;
      for (int unit = 0; unit < view.num_units; unit++)
        if (view.ops[unit][operator_index]) faults.push_back('{unit, operator_index});
    end
  endfunction

  // independent arithmetic of the kernels

  // accumulator read-out with rounding shift and signed 32-bit saturation
  function automatic longint readout(longint sum, int shift);
    longint value;
    value = sum;
    if (shift > 0) value = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    if (value > 64'sh7FFF_FFFF) value = 64'sh7FFF_FFFF;
    if (value < -64'sh8000_0000) value = -64'sh8000_0000;
    return value;
  endfunction

  function automatic int sample16(bit [31:0] word, bit high);
    return high ? int'($signed(word[31:16])) : int'($signed(word[15:0]));
  endfunction

  // one word of a data image that is loaded to data_base
  function automatic void put_word(pg_task_image image, bit [31:0] data_base, bit [31:0] address, bit [31:0] value);
    int index;
    index = int'(address - data_base) / 4;
    while (image.data.size() <= index) image.data.push_back('0);
    image.data[index] = value;
  endfunction

  `include "cases/kernel_fir.svh"
  `include "cases/kernel_fft.svh"
  `include "cases/kernel_dct.svh"

  // one kernel program with its data and the independent results
  class pg_kernel_case;
    string kind;
    pg_program prog;
    pg_kernel_builder builder;
    pg_fir fir;
    pg_fft fft;
    pg_dct dct;

    function new(string kernel, pg_core_view view, bit [31:0] data_base, int unsigned seed);
      kind = kernel;
      prog = new(view);
      builder = new(prog);
      case (kernel)
        "fir16", "fir32": begin
          fir = new((kernel == "fir16") ? 16 : 32, 16, data_base, seed);
          fir.setup(builder);
          builder.emit(fir);
        end
        "fft": begin
          fft = new(32, data_base, seed);
          fft.setup(builder);
          builder.emit(fft);
        end
        "dct": begin
          dct = new(4, data_base, seed);
          dct.rows.setup(builder, 1);
          builder.emit(dct.rows);
          dct.columns.setup(builder, 0);
          builder.emit(dct.columns);
        end
        default: $fatal(1, "unknown kernel %s", kernel);
      endcase
      prog.finish();
    endfunction

    function void image(pg_task_image task_image, bit [31:0] data_base);
      task_image.take(prog);
      task_image.data.delete();
      if (fir != null) fir.image(task_image, data_base);
      if (fft != null) fft.image(task_image, data_base);
      if (dct != null) dct.image(task_image, data_base);
      task_image.req[3] = 1'b1;
    endfunction

    function int outputs();
      if (fir != null) return fir.outputs();
      if (fft != null) return fft.outputs();
      return dct.outputs();
    endfunction

    function bit [31:0] output_addr(int n);
      if (fir != null) return fir.output_addr(n);
      if (fft != null) return fft.output_addr(n);
      return dct.output_addr(n);
    endfunction

    function bit [31:0] expected(int n);
      if (fir != null) return fir.expected(n);
      if (fft != null) return fft.expected(n);
      return dct.expected(n);
    endfunction

    // slot use of each loop, one line per loop
    function string loop_summary(int num_units);
      string text;
      text = "";
      foreach (builder.loops[index]) begin
        loop_report_t loop;
        int used;
        loop = builder.loops[index];
        used = loop.slots - loop.ops_per_class[CLASS_NOP];
        text = {text, $sformatf("%s: body %0d bundles x %0d, %0d of %0d slots (ALU %0d, SHIFT %0d, MAC %0d, MEM %0d, CTRL %0d), %0d full bundles, bound by %s\n",
                                loop.name, loop.body_bundles, loop.count, used, loop.slots, loop.ops_per_class[CLASS_ALU],
                                loop.ops_per_class[CLASS_SHIFT], loop.ops_per_class[CLASS_MAC], loop.ops_per_class[CLASS_MEM],
                                loop.ops_per_class[CLASS_CTRL], loop.full, loop.bound)};
      end
      return text;
    endfunction

    // where a bundle sits: set-up, prologue, body or drain of a loop, or the end
    function string phase(int index);
      foreach (builder.loops[number]) begin
        loop_report_t loop;
        loop = builder.loops[number];
        if (index < loop.first) return $sformatf("%s set-up", loop.name);
        if (index < loop.body_start) return $sformatf("%s prologue %0d", loop.name, index - loop.first);
        if (index < loop.body_start + loop.body_bundles)
          return $sformatf("%s body %0d", loop.name, index - loop.body_start);
        if (index <= loop.last)
          return $sformatf("%s drain %0d", loop.name, index - loop.body_start - loop.body_bundles);
      end
      return "end";
    endfunction

    // bundles that the engine leaves marked under one fault
    function int marked_count(operator_fault_t fault);
      int marked[$];
      marked_bundles(prog, fault, marked);
      return marked.size();
    endfunction

    // every bundle that some single operator fault with a twin leaves marked, so that the
    // router splits it: phase, operations by slot and the faults
    function string split_bundles();
      operator_fault_t faults[$];
      string split_by[int];
      string text;
      twin_faults(prog.view, faults);
      foreach (faults[number]) begin
        int marked[$];
        string label;
        marked_bundles(prog, faults[number], marked);
        label = $sformatf("%s of unit %0d", operator_label(faults[number].operator_index), faults[number].unit);
        foreach (marked[index])
          split_by[marked[index]] = split_by.exists(marked[index]) ? {split_by[marked[index]], ", ", label} : label;
      end
      text = "";
      foreach (split_by[index])
        text = {text, $sformatf("%s: %s (bundle %0d): %s; split by %s\n", kind, phase(index), index,
                                disasm_bundle(prog.bundles[index], prog.view.num_units), split_by[index])};
      if (split_by.size() == 0)
        text = $sformatf("%s: no bundle splits under a single operator fault with a twin\n", kind);
      return text;
    endfunction
  endclass

endpackage
