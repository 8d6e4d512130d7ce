package engine_ref_pkg;

  localparam int MaxUnits = 8;
  localparam int History = 5;

  typedef logic [MaxUnits-1:0][31:0] bundle_t;

  typedef struct packed {
    logic [MaxUnits-1:0][31:0] path;
    logic [31:0] mux;
    logic [31:0] op;
  } fmap_t;

  typedef struct {
    int unit_count;
    int regs;
    logic [3*MaxUnits-1:0] mix;
  } config_t;

  // producer kinds by forwarding reach
  localparam int KindAlu = 0;
  localparam int KindMul = 1;
  localparam int KindLoad = 2;

  typedef struct {
    bit nop;
    bit ctrl;
    bit mem;
    bit load;
    bit store;
    int operator_need;
    bit read_a;
    int reg_a;
    bit read_b;
    int reg_b;
    bit write_gpr;
    int dest;
    int kind;
    bit write_pred;
    int pred_dest;
    bit write_acc;
    int acc_dest;
    bit predicated;
    int pred;
    bit ctrl_reads_ra;
    int ctrl_ra;
    bit legal_fields;
  } op_t;

  // one earlier bundle as the core would run it
  typedef struct {
    bit valid;
    bit illegal;
    bundle_t bundle;
    int issue;
  } history_t;

  typedef history_t history_list_t[History];

  function automatic op_t decode(logic [31:0] word, config_t cfg);
    op_t o;
    int  cls = int'(word[31:29]);
    int  op = int'(word[28:26]);
    int  fn = int'(word[3:0]);
    int  rd = int'(word[21:16]);
    int  ra = int'(word[15:10]);
    int  rb = int'(word[9:4]);
    o = '{default: 0};
    o.operator_need = -1;
    o.legal_fields = 1'b1;
    o.pred = int'(word[24:22]);
    o.predicated = (word[24:22] != 3'd0) || word[25];
    case (cls)
      0: o.nop = 1'b1;

      1: begin
        o.operator_need = 0;
        case (op)
          0: begin
            if (fn <= 9) begin
              o.read_a = 1;
              o.reg_a  = ra;
              o.read_b = 1;
              o.reg_b  = rb;
            end else if (fn == 10) begin
              o.read_a = 1;
              o.reg_a  = ra;
            end else if (fn != 11) o.legal_fields = 0;
            o.write_gpr = 1;
            o.dest = rd;
          end
          1, 6, 7: begin
            o.read_a = 1;
            o.reg_a = ra;
            o.write_gpr = 1;
            o.dest = rd;
          end
          2: begin
            o.write_gpr = 1;
            o.dest = rd;
          end
          3: begin
            o.read_a = 1;
            o.reg_a = rd;
            o.write_gpr = 1;
            o.dest = rd;
          end
          4, 5: begin
            o.read_a = 1;
            o.reg_a  = ra;
            if (op == 4) begin
              o.read_b = 1;
              o.reg_b  = rb;
            end
            o.write_pred = 1;
            o.pred_dest  = rd % 8;
            if (word[21:19] > 3'd5) o.legal_fields = 0;
          end
          default: ;
        endcase
      end

      2: begin
        o.operator_need = 1;
        if (op > 2 || (op < 2 && fn > 4)) o.legal_fields = 0;
        o.read_a = 1;
        o.reg_a  = ra;
        if (op == 0) begin
          o.read_b = 1;
          o.reg_b  = rb;
        end
        o.write_gpr = 1;
        o.dest = rd;
      end

      3: begin
        o.operator_need = 2;
        case (op)
          0: begin
            o.read_a = 1;
            o.reg_a = ra;
            o.read_b = 1;
            o.reg_b = rb;
            o.write_gpr = 1;
            o.dest = rd;
            o.kind = KindMul;
          end
          1, 2, 3: begin
            o.read_a = 1;
            o.reg_a = ra;
            o.read_b = 1;
            o.reg_b = rb;
            o.write_acc = 1;
            o.acc_dest = rd % 4;
          end
          4: begin
            o.write_gpr = 1;
            o.dest = rd;
            o.kind = KindMul;
          end
          5: begin
            o.read_a = 1;
            o.reg_a = ra;
            o.write_acc = 1;
            o.acc_dest = rd % 4;
          end
          default: o.legal_fields = 0;
        endcase
      end

      4: begin
        o.mem = 1;
        o.read_a = 1;
        o.reg_a = ra;
        if (op <= 4) begin
          o.load = 1;
          o.write_gpr = 1;
          o.dest = rd;
          o.kind = KindLoad;
        end else begin
          o.store  = 1;
          o.read_b = 1;
          o.reg_b  = rd;
        end
      end

      5: begin
        o.ctrl = 1;
        case (op)
          1: begin
            o.write_gpr = 1;
            o.dest = rd;
          end
          2, 4: begin
            o.ctrl_reads_ra = 1;
            o.ctrl_ra = ra;
          end
          7: o.legal_fields = 0;
          default: ;
        endcase
        if ((op == 3 || op == 4) && word[9:0] < 10'd3) o.legal_fields = 0;
      end

      default: o.legal_fields = 0;
    endcase
    if (o.read_a && o.reg_a >= cfg.regs) o.legal_fields = 0;
    if (o.read_b && o.reg_b >= cfg.regs) o.legal_fields = 0;
    if (o.write_gpr && o.dest >= cfg.regs) o.legal_fields = 0;
    if (o.ctrl_reads_ra && o.ctrl_ra >= cfg.regs) o.legal_fields = 0;
    return o;
  endfunction

  function automatic bit has_operator(config_t cfg, int unit, int operator_index);
    return cfg.mix[3*unit+operator_index];
  endfunction

  function automatic bit load_store_unit(config_t cfg, int unit);
    return unit >= cfg.unit_count - 2;
  endfunction

  // illegal-bundle check of the instruction set, on the slot positions as fetched
  function automatic bit bundle_legal(bundle_t b, config_t cfg);
    bit [63:0] gpr_written;
    bit [ 7:0] pred_written;
    bit [ 3:0] acc_written;
    gpr_written  = '0;
    pred_written = '0;
    acc_written  = '0;
    for (int u = 0; u < cfg.unit_count; u++) begin
      op_t o = decode(b[u], cfg);
      if (!o.legal_fields) return 0;
      if (o.ctrl && u != 0) return 0;
      if (o.mem && !load_store_unit(cfg, u)) return 0;
      if (o.operator_need >= 0 && !has_operator(cfg, u, o.operator_need)) return 0;
      if (o.write_gpr) begin
        if (gpr_written[o.dest]) return 0;
        gpr_written[o.dest] = 1;
      end
      if (o.write_pred) begin
        if (pred_written[o.pred_dest]) return 0;
        pred_written[o.pred_dest] = 1;
      end
      if (o.write_acc) begin
        if (acc_written[o.acc_dest]) return 0;
        acc_written[o.acc_dest] = 1;
      end
    end
    return 1;
  endfunction

  // conditions 1 and 2 of the capability rule
  function automatic bit static_capable(op_t o, int unit, config_t cfg, fmap_t fmap);
    if (o.nop) return 1;
    if (o.ctrl) return unit == 0;
    if (o.mem && !load_store_unit(cfg, unit)) return 0;
    if (o.operator_need >= 0) begin
      if (!has_operator(cfg, unit, o.operator_need)) return 0;
      if (fmap.op[3*unit+o.operator_need]) return 0;
    end
    if (o.read_a && fmap.mux[2*unit]) return 0;
    if (o.read_b && fmap.mux[2*unit+1]) return 0;
    return 1;
  endfunction

  function automatic int reach(int kind);
    return kind == KindLoad ? 3 : 2;
  endfunction

  function automatic int earliest(int kind);
    return kind == KindAlu ? 1 : (kind == KindMul ? 2 : 3);
  endfunction

  // issue distance of history entry m for a bundle issuing at cycle when
  function automatic int distance(history_list_t hist, int m, int when);
    return when - hist[m].issue;
  endfunction

  // an operand's forwarding candidates at one issue cycle: checks them against the
  // interlock limits (check_paths 0) or against the path bits into unit (check_paths 1)
  function automatic bit operand_ok(int register, int operand, int unit, int when,
                                    history_list_t hist, config_t cfg, fmap_t fmap,
                                    bit check_paths);
    for (int m = 0; m < History; m++) begin
      if (!hist[m].valid || hist[m].illegal) continue;
      for (int p = 0; p < cfg.unit_count; p++) begin
        op_t producer = decode(hist[m].bundle[p], cfg);
        int  d = distance(hist, m, when);
        if (!producer.write_gpr || producer.dest != register) continue;
        if (d > reach(producer.kind)) continue;
        if (!check_paths) begin
          if (d < earliest(producer.kind)) return 0;
        end else begin
          int q = (producer.kind == KindAlu && d == 1) ? 0 : 1;
          if (fmap.path[unit][16*operand+2*p+q]) return 0;
        end
        if (!producer.predicated) return 1;
      end
    end
    return 1;
  endfunction

  // operand and control interlocks, which do not depend on the placement
  function automatic bit interlocks_met(bundle_t b, int when, history_list_t hist, config_t cfg);
    for (int u = 0; u < cfg.unit_count; u++) begin
      op_t o = decode(b[u], cfg);
      if (o.read_a && !operand_ok(o.reg_a, 0, u, when, hist, cfg, '0, 0)) return 0;
      if (o.read_b && !operand_ok(o.reg_b, 1, u, when, hist, cfg, '0, 0)) return 0;
      if (o.ctrl) begin
        for (int m = 0; m < History; m++) begin
          if (!hist[m].valid || hist[m].illegal) continue;
          for (int p = 0; p < cfg.unit_count; p++) begin
            op_t producer = decode(hist[m].bundle[p], cfg);
            int  d = distance(hist, m, when);
            if (o.pred != 0 && producer.write_pred && producer.pred_dest == o.pred && d < 3)
              return 0;
            if (o.ctrl_reads_ra && producer.write_gpr && producer.dest == o.ctrl_ra &&
                d < (producer.kind == KindLoad ? 5 : 4))
              return 0;
          end
        end
      end
    end
    return 1;
  endfunction

  function automatic int previous_issue(history_list_t hist);
    return hist[0].valid ? hist[0].issue : -100;
  endfunction

  // first issue when that meets the operand and control interlocks
  function automatic int operand_issue(bundle_t b, history_list_t hist, config_t cfg);
    int when = previous_issue(hist) + 1;
    while (!interlocks_met(b, when, hist, cfg)) when++;
    return when;
  endfunction

  // the multi-cycle operation rule against the previous bundle
  function automatic bit write_port_conflict(op_t o, int unit, int when, history_list_t hist,
                                             config_t cfg);
    op_t previous;
    if (!hist[0].valid || hist[0].illegal || when != hist[0].issue + 1) return 0;
    if (!load_store_unit(cfg, unit)) return 0;
    previous = decode(hist[0].bundle[unit], cfg);
    return previous.load && o.write_gpr && !o.load;
  endfunction

  // issue when of a bundle in a fault-free core, the multi-cycle wait included
  function automatic int issue_time(bundle_t b, history_list_t hist, config_t cfg);
    int when = operand_issue(b, hist, cfg);
    for (int u = 0; u < cfg.unit_count; u++)
    if (write_port_conflict(decode(b[u], cfg), u, when, hist, cfg)) return when + 1;
    return when;
  endfunction

  // condition 3 at a given issue cycle
  function automatic bit paths_healthy(op_t o, int unit, int when, history_list_t hist,
                                       config_t cfg, fmap_t fmap);
    if (o.read_a && !operand_ok(o.reg_a, 0, unit, when, hist, cfg, fmap, 1)) return 0;
    if (o.read_b && !operand_ok(o.reg_b, 1, unit, when, hist, cfg, fmap, 1)) return 0;
    return 1;
  endfunction

  // at a loop body's third bundle the loop end may have loaded any operand three cycles before,
  // on either load-store unit, so its write-back paths into the operand must be healthy
  function automatic bit loop_end_paths_healthy(op_t o, int unit, config_t cfg, fmap_t fmap);
    for (int p = 0; p < cfg.unit_count; p++) begin
      if (!load_store_unit(cfg, p)) continue;
      if (o.read_a && fmap.path[unit][2*p+1]) return 0;
      if (o.read_b && fmap.path[unit][16+2*p+1]) return 0;
    end
    return 1;
  endfunction

  // an operation on unit at the given issue cycle, moved or on its own slot; at a loop body's
  // first bundle (loop_entry) a moved register write is kept off the load-store units
  function automatic bit can_run(op_t o, int unit, bit moved, int when, bit loop_entry,
                                 bit loop_third, history_list_t hist, config_t cfg, fmap_t fmap);
    if (!static_capable(o, unit, cfg, fmap)) return 0;
    if (o.nop) return 1;
    if (!paths_healthy(o, unit, when, hist, cfg, fmap)) return 0;
    if (loop_third && !loop_end_paths_healthy(o, unit, cfg, fmap)) return 0;
    if (moved && write_port_conflict(o, unit, when, hist, cfg)) return 0;
    if (moved && loop_entry && load_store_unit(cfg, unit) && o.write_gpr && !o.load) return 0;
    return 1;
  endfunction

  // the issue cycle of a bundle as it was read, which moves do not change
  function automatic bit every_operation_stays(bundle_t b, bit loop_third, history_list_t hist,
                                               config_t cfg, fmap_t fmap);
    int when = issue_time(b, hist, cfg);
    for (int u = 0; u < cfg.unit_count; u++)
    if (!can_run(decode(b[u], cfg), u, 0, when, 0, loop_third, hist, cfg, fmap)) return 0;
    return 1;
  endfunction

  // exhaustive search: does any permutation of the bundle put every operation on a unit
  // that can execute it, keep control in slot 0 and keep the stores in slot order
  function automatic bit assign_from(int slot, bundle_t b, bit [MaxUnits-1:0] taken,
                                     int target[MaxUnits], bit [MaxUnits-1:0][MaxUnits-1:0] ok,
                                     config_t cfg);
    op_t o;
    if (slot == cfg.unit_count) begin
      int last_store = -1;
      for (int s = 0; s < cfg.unit_count; s++) begin
        if (!decode(b[s], cfg).store) continue;
        if (target[s] < last_store) return 0;
        last_store = target[s];
      end
      return 1;
    end
    o = decode(b[slot], cfg);
    if (o.nop) return assign_from(slot + 1, b, taken, target, ok, cfg);
    for (int v = 0; v < cfg.unit_count; v++) begin
      if (taken[v] || !ok[slot][v]) continue;
      taken[v] = 1;
      target[slot] = v;
      if (assign_from(slot + 1, b, taken, target, ok, cfg)) return 1;
      taken[v] = 0;
    end
    return 0;
  endfunction

  function automatic bit permutation_exists(bundle_t b, bit loop_entry, bit loop_third,
                                            history_list_t hist, config_t cfg, fmap_t fmap);
    bit [MaxUnits-1:0][MaxUnits-1:0] ok;
    bit [MaxUnits-1:0] taken;
    int target[MaxUnits];
    int when = issue_time(b, hist, cfg);
    ok = '0;
    taken = '0;
    for (int s = 0; s < MaxUnits; s++) target[s] = -1;
    for (int s = 0; s < cfg.unit_count; s++) begin
      op_t o = decode(b[s], cfg);
      for (int v = 0; v < cfg.unit_count; v++)
      ok[s][v] = can_run(o, v, v != s, when, loop_entry, loop_third, hist, cfg, fmap);
    end
    return assign_from(0, b, taken, target, ok, cfg);
  endfunction

  // what an engine output breaks, or an empty string
  function automatic string output_fault(bundle_t in_bundle, bundle_t out_bundle, bit loop_third,
                                         history_list_t hist, config_t cfg, fmap_t fmap);
    int source[MaxUnits];
    bit [MaxUnits-1:0] used;
    int when;
    int last_store;
    used = '0;
    for (int v = 0; v < cfg.unit_count; v++) begin
      source[v] = -1;
      for (int s = 0; s < cfg.unit_count; s++)
      if (!used[s] && in_bundle[s] == out_bundle[v] && (source[v] < 0 || s == v)) source[v] = s;
      if (source[v] < 0)
        return $sformatf("slot %0d holds %08h, which is not in the input", v, out_bundle[v]);
      used[source[v]] = 1;
    end
    when = issue_time(in_bundle, hist, cfg);
    last_store = -1;
    for (int v = 0; v < cfg.unit_count; v++) begin
      op_t o = decode(out_bundle[v], cfg);
      bit  moved = source[v] != v;
      if (!static_capable(o, v, cfg, fmap))
        return $sformatf("slot %0d (from %0d) lacks operator, mux or slot class", v, source[v]);
      if (!o.nop && !paths_healthy(o, v, when, hist, cfg, fmap))
        return $sformatf("slot %0d (from %0d) needs a faulty forwarding path", v, source[v]);
      if (!o.nop && loop_third && !loop_end_paths_healthy(o, v, cfg, fmap))
        return $sformatf("slot %0d (from %0d) needs a faulty loop-end path", v, source[v]);
      if (!o.nop && moved && write_port_conflict(o, v, when, hist, cfg))
        return $sformatf("slot %0d (from %0d) writes a register behind a load", v, source[v]);
    end
    for (int s = 0; s < cfg.unit_count; s++) begin
      if (!decode(in_bundle[s], cfg).store) continue;
      for (int v = 0; v < cfg.unit_count; v++) begin
        if (source[v] != s) continue;
        if (v < last_store) return "two stores exchanged";
        last_store = v;
      end
    end
    return "";
  endfunction

  function automatic string bundle_text(bundle_t b, int count);
    string text = "";
    for (int u = 0; u < count; u++) text = {text, $sformatf("%s%08h", u == 0 ? "" : " ", b[u])};
    return text;
  endfunction

endpackage
