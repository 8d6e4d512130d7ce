  // Expected pairs come from the choice rule of the repair chapter, worked over the bundles
  // that a core issued, and from the duplication checker.

  localparam int DUP_REVIEW_EPOCH = `PG_DUP_EPOCH;
  // cycles by which an issue's rotation may be misjudged at an epoch boundary
  localparam int DUP_REVIEW_SLACK = 3;
  // field faults: bit 30 of an ALU result stuck at 0, bit 4 of a product stuck at 0
  localparam bit [39:0] DUP_REVIEW_ALU_BIT = 40'h00_4000_0000;
  localparam bit [39:0] DUP_REVIEW_PRODUCT_BIT = 40'h00_0000_0010;
  localparam bit [31:0] DUP_REVIEW_RECORD_FIELDS = 32'h8037_73FF;
  localparam bit [31:0] DUP_REVIEW_IRQ_BIT = 32'h1 << `PG_IRQ_STATUS_DUP;
  localparam bit [31:0] DUP_REVIEW_PENDING_BIT = 32'h1 << `PG_IRQ_SRC_DUP;

  typedef struct {
    bit [31:0] ctrl;
    bit [31:0] status;
    bit [31:0] pairs;
    bit [31:0] mismatches;
    bit [31:0] record;
    bit [31:0] suspect;
    bit [31:0] participants;
  } dup_review_regs_t;

  typedef struct {
    longint unsigned cycle;
    int pc;
  } dup_review_issue_t;

  typedef struct {
    int duplicate;
    int primary;
    int operator_index;
  } dup_review_pair_t;

  typedef struct {
    int reroute_slot;
    int reroute_unit;
    bit [7:0] delayed;
    bit [7:0] loads;
  } dup_review_route_t;

  typedef struct {
    longint unsigned from_cycle;
    longint unsigned to_cycle;
    bit value;
  } dup_review_change_t;

  typedef struct {
    int unsigned pairs_min;
    int unsigned pairs_max;
    int unsigned watched_min;
    int unsigned watched_max;
    bit [31:0] participants_must;
    bit [31:0] participants_may;
    int unsigned bundles;
    int unsigned uncertain;
  } dup_review_expect_t;

  // choice rule inputs per core
  bit [31:0] dup_review_fmap_op[NUM_CORES];
  bit [31:0] dup_review_fmap_mux[NUM_CORES];
  bit dup_review_delay_only[NUM_CORES];
  bit dup_review_enable_initial[NUM_CORES];
  dup_review_change_t dup_review_changes[NUM_CORES][$];
  // pairs of one operator in chosen bundles, counted apart
  bit dup_review_watch[NUM_CORES][int];
  int dup_review_watch_unit[NUM_CORES];
  int dup_review_watch_operator[NUM_CORES];

  // issues and mismatch events since reset
  dup_review_issue_t dup_review_issues[NUM_CORES][$];
  longint unsigned dup_review_event_cycles[NUM_CORES][$];

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_dup_review
    always @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        dup_review_issues[core].delete();
        dup_review_event_cycles[core].delete();
      end else begin
        if (dut.g_core[core].u_core.issue_valid === 1'b1 && dut.g_core[core].u_core.selftest_busy !== 1'b1)
          dup_review_issues[core].push_back('{pg_tb_pkg::cycle, int'(dut.g_core[core].u_core.issue_pc)});
        if (dut.g_core[core].u_core.dup_event === 1'b1) dup_review_event_cycles[core].push_back(pg_tb_pkg::cycle);
      end
    end
  end

  // duplication checker hooks; the blocks of cores that are not built keep the dispatch legal
  for (genvar core = 0; core < `PG_MAX_CORES; core++) begin : g_dup_review_checker
    if (core < NUM_CORES) begin : g_present
      function automatic int unsigned pairs();
        return dut.g_core[core].u_core.u_dup_checker.pairs_expected;
      endfunction

      function automatic void allow(bit value);
        dut.g_core[core].u_core.u_dup_checker.mismatch_expected_ok = value;
      endfunction
    end else begin : g_present
      function automatic int unsigned pairs();
        return 0;
      endfunction

      function automatic void allow(bit value);
      endfunction
    end
  end

  function automatic int unsigned dup_review_checker_pairs(int core);
    case (core)
      0: return g_dup_review_checker[0].g_present.pairs();
      1: return g_dup_review_checker[1].g_present.pairs();
      2: return g_dup_review_checker[2].g_present.pairs();
      3: return g_dup_review_checker[3].g_present.pairs();
      4: return g_dup_review_checker[4].g_present.pairs();
      5: return g_dup_review_checker[5].g_present.pairs();
      6: return g_dup_review_checker[6].g_present.pairs();
      default: return g_dup_review_checker[7].g_present.pairs();
    endcase
  endfunction

  // mismatches expected under a field fault
  function automatic void dup_review_allow_mismatch(int core, bit value);
    case (core)
      0: g_dup_review_checker[0].g_present.allow(value);
      1: g_dup_review_checker[1].g_present.allow(value);
      2: g_dup_review_checker[2].g_present.allow(value);
      3: g_dup_review_checker[3].g_present.allow(value);
      4: g_dup_review_checker[4].g_present.allow(value);
      5: g_dup_review_checker[5].g_present.allow(value);
      6: g_dup_review_checker[6].g_present.allow(value);
      default: g_dup_review_checker[7].g_present.allow(value);
    endcase
  endfunction

  // DUP_PAIRS of a halted core
  task automatic dup_review_expect_checker(int core, bit [31:0] pairs, string when);
    check(pairs == 32'(dup_review_checker_pairs(core)),
          $sformatf("%s: core %0d DUP_PAIRS %0d, the duplication checker predicts %0d", when, core, pairs,
                    dup_review_checker_pairs(core)));
  endtask

  // settings of a new run
  function automatic void dup_review_clear_settings();
    for (int core = 0; core < NUM_CORES; core++) begin
      dup_review_fmap_op[core] = '0;
      dup_review_fmap_mux[core] = '0;
      dup_review_delay_only[core] = 1'b0;
      dup_review_enable_initial[core] = 1'b0;
      dup_review_changes[core].delete();
      dup_review_watch[core].delete();
      dup_review_watch_unit[core] = -1;
      dup_review_watch_operator[core] = -1;
      dup_review_allow_mismatch(core, 1'b0);
    end
  endfunction

  function automatic void dup_review_setup();
    setup_environment();
    u_plant.clear();
    u_mem.clear_memory();
    u_mem.clear_error_lines();
    dup_review_clear_settings();
  endfunction

  function automatic int dup_review_bundle(pg_program prog, int slots[$], slot_t ops[$]);
    int index;
    index = prog.new_bundle();
    foreach (slots[entry]) prog.put(index, slots[entry], ops[entry]);
    return index;
  endfunction

  function automatic bit [31:0] dup_review_bit(int unit, int operator_index);
    return 32'h1 << (3 * unit + operator_index);
  endfunction

  function automatic bit [31:0] dup_review_record(int pc, int primary, int duplicate, int operator_index);
    bit [31:0] value;
    value = '0;
    value[`PG_DUP_RECORD_PC] = 10'(pc);
    value[`PG_DUP_RECORD_PRIMARY] = 3'(primary);
    value[`PG_DUP_RECORD_DUPLICATE] = 3'(duplicate);
    value[`PG_DUP_RECORD_OPERATOR] = 2'(operator_index);
    value[`PG_DUP_RECORD_VALID] = 1'b1;
    return value;
  endfunction

  function automatic string dup_review_record_text(bit [31:0] record);
    return $sformatf("valid %0d, bundle %0d, primary %0d, duplicate %0d, operator %0d", record[`PG_DUP_RECORD_VALID],
                     record[`PG_DUP_RECORD_PC], record[`PG_DUP_RECORD_PRIMARY], record[`PG_DUP_RECORD_DUPLICATE],
                     record[`PG_DUP_RECORD_OPERATOR]);
  endfunction

  task automatic dup_review_read(int core, output dup_review_regs_t regs);
    reg_read(repair_reg(core, `PG_REP_DUP_CTRL), regs.ctrl);
    reg_read(repair_reg(core, `PG_REP_DUP_STATUS), regs.status);
    reg_read(repair_reg(core, `PG_REP_DUP_PAIRS), regs.pairs);
    reg_read(repair_reg(core, `PG_REP_DUP_MISMATCHES), regs.mismatches);
    reg_read(repair_reg(core, `PG_REP_DUP_RECORD), regs.record);
    reg_read(repair_reg(core, `PG_REP_DUP_SUSPECT), regs.suspect);
    reg_read(repair_reg(core, `PG_REP_DUP_PARTICIPANTS), regs.participants);
  endtask

  // DUP_CTRL before boot
  task automatic dup_review_set_ctrl(int core, bit [1:0] value);
    bit [31:0] read_back;
    reg_write(repair_reg(core, `PG_REP_DUP_CTRL), 32'(value));
    reg_read(repair_reg(core, `PG_REP_DUP_CTRL), read_back);
    check(read_back[1:0] == value, $sformatf("core %0d DUP_CTRL reads 0x%08h, written 0x%0h", core, read_back, value));
    dup_review_enable_initial[core] = value[`PG_DUP_CTRL_ENABLE];
    dup_review_changes[core].delete();
  endtask

  // DUP_CTRL while the core runs. Issues seen from the call to three cycles after the answer
  // may have read either value.
  task automatic dup_review_change_ctrl(int core, bit [1:0] value);
    longint unsigned call_cycle;
    call_cycle = pg_tb_pkg::cycle;
    reg_write(repair_reg(core, `PG_REP_DUP_CTRL), 32'(value));
    dup_review_changes[core].push_back('{call_cycle, pg_tb_pkg::cycle + 3, value[`PG_DUP_CTRL_ENABLE]});
  endtask

  // reset and repair settings, before DUP_CTRL and debug_boot_start
  task automatic dup_review_prepare();
    install_tasks(TABLE_ADDR);
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    configure_repair();
  endtask

  task automatic dup_review_wait_halted(int core, int max_cycles, string when, output bit ok);
    bit [31:0] state;
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    ok = 0;
    state = '0;
    while (pg_tb_pkg::cycle - start < max_cycles) begin
      reg_read(core_reg(core, `PG_CORE_STATE), state);
      if (state[5]) begin
        ok = 1;
        break;
      end
      repeat (16) @(posedge clk);
    end
    check(ok, $sformatf("%s: core %0d not halted within %0d cycles, STATE 0x%02h", when, core, max_cycles, state));
    if (ok)
      check(state[3:0] == `PG_ST_HALTED && !state[4], $sformatf("%s: core %0d STATE 0x%02h, expected halted", when,
                                                               core, state));
  endtask

  // The model steps over the bundles the core issued. An interrupt that the core took is
  // replayed by the model inside its step, so the issue at the take's count is its vector.
  function automatic void dup_review_follow(int core, string when);
    while (issued_pcs[core].size() > 0) begin
      bit [9:0] address;
      int expected;
      address = issued_pcs[core].pop_front();
      expected = model.pc[core];
      if (model.irq_schedule[core].size() > 0 && model.irq_schedule[core][0].count == model.bundles_executed[core])
        expected = (irq_vbase[core] + 4 * (model.irq_schedule[core][0].source + 1)) % PTCM_DEPTH;
      if (!model.running[core] || address != 10'(expected)) begin
        fail($sformatf("%s: core %0d issued bundle %0d, the model executes %0d next%s", when, core, address, expected,
                       model.running[core] ? "" : " after it halted"));
        issued_pcs[core].delete();
        break;
      end
      model.step(core);
    end
  endfunction

  // model after a halt
  function automatic void dup_review_sync(int core, bit at_halt_operation, string when);
    dup_review_follow(core, when);
    if (at_halt_operation)
      check(!model.running[core], $sformatf("%s: core %0d halted, the model still runs at bundle %0d", when, core,
                                            model.pc[core]));
    else model_halted(core);
    model.fw_core_halted[core] = 1'b1;
  endfunction

  task automatic dup_review_start(int core, int entry_bundle);
    reg_write(core_reg(core, `PG_CORE_ENTRY), 32'(entry_bundle));
    model.reg_write32(int'(core_reg(core, `PG_CORE_ENTRY)), 32'(entry_bundle));
    reg_write(core_reg(core, `PG_CORE_CTRL), 32'h1);
    model.debug_start(core);
    model.fw_core_halted[core] = 1'b0;
  endtask

  // a few cycles into the next epoch of a rotation
  task automatic dup_review_wait_epoch(int rotation, int into);
    longint epoch;
    longint now;
    now = longint'(pg_tb_pkg::cycle) - longint'(release_cycle);
    epoch = now / DUP_REVIEW_EPOCH + 1;
    while (epoch % NUM_UNITS != rotation) epoch++;
    while (longint'(pg_tb_pkg::cycle) - longint'(release_cycle) < epoch * DUP_REVIEW_EPOCH + into) @(posedge clk);
  endtask

  task automatic dup_review_wait_until(longint unsigned target);
    while (pg_tb_pkg::cycle < target) @(posedge clk);
  endtask

  // cycle-exact host write, presented in the next cycle
  task automatic dup_review_direct_write(bit [31:0] offset, bit [31:0] data, output longint unsigned issued,
                                         output longint unsigned answered);
    bit [1:0] resp;
    u_host.direct_write(offset, data, 4'hF, 64, resp, issued, answered);
    check(resp == RESP_OKAY_CODE, $sformatf("direct write of register 0x%04h answered %0d", offset, resp));
  endtask

  // choice rule of the repair chapter

  function automatic bit [1:0] dup_review_operands(slot_t op);
    int code;
    code = f_op(op);
    case (f_class(op))
      CLASS_ALU:
        case (code)
          ALU_RR: return (f_fn(op) == FN_MFSR) ? 2'b00 : (f_fn(op) == FN_MOV) ? 2'b01 : 2'b11;
          ALU_MOVI: return 2'b00;
          ALU_CMP: return 2'b11;
          default: return 2'b01;
        endcase
      CLASS_SHIFT: return (code == SHIFT_RR) ? 2'b11 : 2'b01;
      CLASS_MAC:
        case (code)
          MAC_ACCRD: return 2'b00;
          MAC_ACCWR: return 2'b01;
          default: return 2'b11;
        endcase
      CLASS_MEM: return (code >= MEM_STW) ? 2'b11 : 2'b01;
      default: return 2'b00;
    endcase
  endfunction

  function automatic bit dup_review_writes_register(slot_t op);
    case (f_class(op))
      CLASS_ALU: return f_op(op) != ALU_CMP && f_op(op) != ALU_CMPI;
      CLASS_SHIFT: return 1'b1;
      CLASS_MAC: return f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit dup_review_is_load(slot_t op);
    return f_class(op) == CLASS_MEM && f_op(op) <= MEM_LDBU;
  endfunction

  function automatic bit dup_review_is_store(slot_t op);
    return f_class(op) == CLASS_MEM && f_op(op) >= MEM_STW;
  endfunction

  function automatic int dup_review_operator(slot_t op);
    case (f_class(op))
      CLASS_ALU: return `PG_OPERATOR_ALU;
      CLASS_SHIFT: return `PG_OPERATOR_SHIFT;
      CLASS_MAC: return `PG_OPERATOR_MAC;
      default: return -1;
    endcase
  endfunction

  // conditions 1 and 2 of the capability rule
  function automatic bit dup_review_static(int core, slot_t op, int unit);
    bit [1:0] operands;
    case (f_class(op))
      CLASS_NOP: return 1'b1;
      CLASS_ALU, CLASS_SHIFT, CLASS_MAC: begin
        int operator_index;
        operator_index = dup_review_operator(op);
        if (!views[core].ops[unit][operator_index] || dup_review_fmap_op[core][3*unit+operator_index]) return 1'b0;
      end
      CLASS_MEM: if (!views[core].is_lsu(unit)) return 1'b0;
      default: return unit == 0;
    endcase
    operands = dup_review_operands(op);
    return !(operands[0] && dup_review_fmap_mux[core][2*unit]) && !(operands[1] && dup_review_fmap_mux[core][2*unit+1]);
  endfunction

  function automatic bit dup_review_idle(bundle_t bundle, int unit);
    slot_t op;
    op = bundle_get(bundle, unit);
    if (f_class(op) == CLASS_NOP) return 1'b1;
    return unit == 0 && f_class(op) == CLASS_CTRL && (f_op(op) == CTRL_BR || f_op(op) == CTRL_LOOP ||
                                                      f_op(op) == CTRL_RETI || f_op(op) == CTRL_HALT);
  endfunction

  function automatic int dup_review_acc_read(slot_t op);
    if (f_class(op) != CLASS_MAC) return -1;
    if (f_op(op) == MAC_MAC || f_op(op) == MAC_MSU) return f_acc(op);
    if (f_op(op) == MAC_ACCRD) return f_acc_src(op);
    return -1;
  endfunction

  function automatic int dup_review_acc_write(slot_t op);
    if (f_class(op) != CLASS_MAC || f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD) return -1;
    return f_acc(op);
  endfunction

  // router's first issue cycle under operator and mux faults
  function automatic dup_review_route_t dup_review_route(int core, bundle_t bundle, bit [7:0] loaded);
    dup_review_route_t route;
    bit [7:0] stuck;
    bit [7:0] previous;
    route.reroute_slot = -1;
    route.reroute_unit = -1;
    route.delayed = '0;
    route.loads = '0;
    stuck = '0;
    for (int slot = 0; slot < NUM_UNITS; slot++) begin
      slot_t op;
      op = bundle_get(bundle, slot);
      if (f_class(op) == CLASS_NOP || f_class(op) == CLASS_CTRL) continue;
      if (!dup_review_static(core, op, slot)) stuck[slot] = 1'b1;
    end

    // one reroute, of the lowest slot that cannot stay
    if (!dup_review_delay_only[core]) begin
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        slot_t op;
        if (!stuck[slot]) continue;
        op = bundle_get(bundle, slot);
        for (int unit = 0; unit < NUM_UNITS; unit++) begin
          if (!dup_review_idle(bundle, unit) || !dup_review_static(core, op, unit)) continue;
          if (loaded[unit] && dup_review_writes_register(op)) continue;
          route.reroute_slot = slot;
          route.reroute_unit = unit;
          break;
        end
        break;
      end
    end
    route.delayed = stuck;
    if (route.reroute_slot >= 0) route.delayed[route.reroute_slot] = 1'b0;

    // bundle order of memory and accumulators
    do begin
      previous = route.delayed;
      for (int slot = 0; slot < NUM_UNITS; slot++) begin
        slot_t op;
        if (!route.delayed[slot]) continue;
        op = bundle_get(bundle, slot);
        for (int other = 0; other < NUM_UNITS; other++) begin
          slot_t other_op;
          other_op = bundle_get(bundle, other);
          if (dup_review_is_load(op) && dup_review_is_store(other_op)) route.delayed[other] = 1'b1;
          if (dup_review_is_store(op) && dup_review_is_store(other_op) && other > slot) route.delayed[other] = 1'b1;
          if (dup_review_acc_read(op) >= 0 && dup_review_acc_write(other_op) == dup_review_acc_read(op))
            route.delayed[other] = 1'b1;
        end
      end
    end while (route.delayed != previous);

    for (int slot = 0; slot < NUM_UNITS; slot++) begin
      if (!dup_review_is_load(bundle_get(bundle, slot)) || route.delayed[slot]) continue;
      route.loads[(slot == route.reroute_slot) ? route.reroute_unit : slot] = 1'b1;
    end
    return route;
  endfunction

  // duplicates of one rotation
  function automatic void dup_review_choose(int core, bundle_t bundle, dup_review_route_t route, int rotation,
                                            bit [7:0] loaded, ref dup_review_pair_t pairs[$]);
    pairs.delete();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (!dup_review_idle(bundle, unit) || unit == route.reroute_unit) continue;
      for (int step = 0; step < NUM_UNITS; step++) begin
        int slot;
        slot_t op;
        slot = (rotation + unit + step) % NUM_UNITS;
        op = bundle_get(bundle, slot);
        if (dup_review_operator(op) < 0 || !dup_review_static(core, op, unit)) continue;

        // a pick that is delayed, rerouted or refused by condition 4 gives no duplicate
        if (!route.delayed[slot] && slot != route.reroute_slot && !(loaded[unit] && dup_review_writes_register(op)))
          pairs.push_back('{unit, slot, dup_review_operator(op)});
        break;
      end
    end
  endfunction

  function automatic int dup_review_rotation(longint c);
    if (c < 0) c = 0;
    return int'((c / DUP_REVIEW_EPOCH) % NUM_UNITS);
  endfunction

  // The first issue cycle is the cycle before the edge that showed the issue, give or take the
  // slack, and up to 2*NUM_UNITS cycles earlier for a split bundle.
  function automatic void dup_review_rotations(longint unsigned sample, int back, ref int rotations[$]);
    longint id_cycle;
    int first;
    int last;
    id_cycle = longint'(sample) - 1 - longint'(release_cycle);
    first = dup_review_rotation(id_cycle - back);
    last = dup_review_rotation(id_cycle + DUP_REVIEW_SLACK);
    rotations.delete();
    rotations.push_back(first);
    if (last != first) rotations.push_back(last);
  endfunction

  // ENABLE values an issue may have read
  function automatic bit [1:0] dup_review_enable_at(int core, longint unsigned sample);
    bit [1:0] possible;
    dup_review_change_t changes[$];
    possible = dup_review_enable_initial[core] ? 2'b10 : 2'b01;
    changes = dup_review_changes[core];
    foreach (changes[index]) begin
      dup_review_change_t change;
      change = changes[index];
      if (sample > change.to_cycle) possible = change.value ? 2'b10 : 2'b01;
      else if (sample >= change.from_cycle) possible |= change.value ? 2'b10 : 2'b01;
    end
    return possible;
  endfunction

  // pairs, watched pairs and participants from an issue on
  function automatic void dup_review_predict(int core, bundle_t image[$], int first, ref dup_review_expect_t result);
    result.pairs_min = 0;
    result.pairs_max = 0;
    result.watched_min = 0;
    result.watched_max = 0;
    result.participants_must = '0;
    result.participants_may = '0;
    result.bundles = 0;
    result.uncertain = 0;
    for (int index = first; index < dup_review_issues[core].size(); index++) begin
      dup_review_issue_t issue;
      bundle_t bundle;
      dup_review_route_t plain;
      int rotations[$];
      bit [7:0] load_options[$];
      bit [1:0] enables;
      int unsigned low;
      int unsigned high;
      int unsigned watched_low;
      int unsigned watched_high;
      bit [31:0] every;
      bit [31:0] any;
      issue = dup_review_issues[core][index];
      bundle = (issue.pc < image.size()) ? image[issue.pc] : '0;
      plain = dup_review_route(core, bundle, '0);
      dup_review_rotations(issue.cycle, DUP_REVIEW_SLACK + ((plain.delayed != 0) ? 2 * NUM_UNITS : 0), rotations);

      // loads of the previous issue cycle, exact only behind a bundle of one issue cycle
      load_options.delete();
      if (index == 0) begin
        load_options.push_back('0);
      end else begin
        dup_review_issue_t earlier;
        bundle_t earlier_bundle;
        dup_review_route_t earlier_route;
        bit [7:0] any_load;
        earlier = dup_review_issues[core][index-1];
        earlier_bundle = (earlier.pc < image.size()) ? image[earlier.pc] : '0;
        earlier_route = dup_review_route(core, earlier_bundle, '0);
        any_load = '0;
        for (int slot = 0; slot < NUM_UNITS; slot++)
          if (dup_review_is_load(bundle_get(earlier_bundle, slot))) any_load |= 8'(3) << (NUM_UNITS - 2);
        if (issue.cycle == earlier.cycle + 1 && earlier_route.delayed == 0) begin
          load_options.push_back(earlier_route.loads);
        end else begin
          load_options.push_back('0);
          if (any_load != 0) load_options.push_back(any_load);
        end
      end
      enables = dup_review_enable_at(core, issue.cycle);

      low = '1;
      high = 0;
      watched_low = '1;
      watched_high = 0;
      every = '1;
      any = '0;
      foreach (rotations[r])
        foreach (load_options[l])
          for (int enable = 0; enable < 2; enable++) begin
            dup_review_route_t route;
            dup_review_pair_t pairs[$];
            int unsigned watched;
            bit [31:0] bits;
            if (!enables[enable]) continue;
            route = dup_review_route(core, bundle, load_options[l]);
            if (enable) dup_review_choose(core, bundle, route, rotations[r], load_options[l], pairs);
            else pairs.delete();
            watched = 0;
            bits = '0;
            foreach (pairs[p]) begin
              bits |= dup_review_bit(pairs[p].duplicate, pairs[p].operator_index);
              bits |= dup_review_bit(pairs[p].primary, pairs[p].operator_index);
              if (dup_review_watch[core].exists(issue.pc) &&
                  pairs[p].operator_index == dup_review_watch_operator[core] &&
                  (pairs[p].duplicate == dup_review_watch_unit[core] ||
                   pairs[p].primary == dup_review_watch_unit[core]))
                watched++;
            end
            if (pairs.size() < low) low = pairs.size();
            if (pairs.size() > high) high = pairs.size();
            if (watched < watched_low) watched_low = watched;
            if (watched > watched_high) watched_high = watched;
            every &= bits;
            any |= bits;
          end
      result.pairs_min += low;
      result.pairs_max += high;
      result.watched_min += watched_low;
      result.watched_max += watched_high;
      result.participants_must |= every;
      result.participants_may |= any;
      result.bundles++;
      if (low != high) result.uncertain++;
    end
  endfunction

  // DUP_PAIRS since reset, DUP_PARTICIPANTS since its clear
  task automatic dup_review_check_choice(int core, bundle_t image[$], dup_review_regs_t regs, string when,
                                         input int participants_first = 0);
    dup_review_expect_t expected;
    dup_review_expect_t since_clear;
    dup_review_predict(core, image, 0, expected);
    dup_review_predict(core, image, participants_first, since_clear);
    note($sformatf("%s: core %0d, %0d bundles issued, %0d to %0d pairs by the choice rule (%0d uncertain), %0d seen",
                   when, core, expected.bundles, expected.pairs_min, expected.pairs_max, expected.uncertain,
                   regs.pairs));
    check(regs.pairs >= expected.pairs_min && regs.pairs <= expected.pairs_max,
          $sformatf("%s: core %0d DUP_PAIRS %0d, the choice rule gives %0d to %0d", when, core, regs.pairs,
                    expected.pairs_min, expected.pairs_max));
    check((regs.participants & since_clear.participants_must) == since_clear.participants_must &&
          (regs.participants & ~since_clear.participants_may) == 0,
          $sformatf("%s: core %0d DUP_PARTICIPANTS 0x%06h, the choice rule gives at least 0x%06h and at most 0x%06h",
                    when, core, regs.participants, since_clear.participants_must, since_clear.participants_may));
  endtask

  // nothing mismatched since reset
  function automatic void dup_review_check_clean(int core, dup_review_regs_t regs, string when);
    check(regs.status[1:0] == 2'b00, $sformatf("%s: core %0d DUP_STATUS 0x%0h, expected clear", when, core,
                                               regs.status));
    check(regs.mismatches == 0, $sformatf("%s: core %0d DUP_MISMATCHES %0d, expected none", when, core,
                                          regs.mismatches));
    check((regs.record & DUP_REVIEW_RECORD_FIELDS) == 0,
          $sformatf("%s: core %0d DUP_RECORD %s, expected no record", when, core, dup_review_record_text(regs.record)));
    check(regs.suspect == 0, $sformatf("%s: core %0d DUP_SUSPECT 0x%06h, expected empty", when, core, regs.suspect));
  endfunction

  // result stores, two per bundle
  function automatic void dup_review_store_results(pg_program prog, int base, int registers[$]);
    for (int entry = 0; entry < registers.size(); entry += 2) begin
      int index;
      index = prog.new_bundle();
      prog.put(index, NUM_UNITS - 2, enc_stw(registers[entry], base, 4 * entry));
      if (entry + 1 < registers.size())
        prog.put(index, NUM_UNITS - 1, enc_stw(registers[entry+1], base, 4 * entry + 4));
    end
  endfunction

  function automatic void dup_review_one_task(pg_program prog, int core, int unsigned salt);
    pg_task_image image;
    image = new(core);
    fill_data(image, 64, salt);
    image.take(prog);
    image.req[3] = 1'b1;
    images.push_back(image);
  endfunction

  // DD-1: a two-bundle loop X, Y with only unit 3 idle and four candidates in each. A field
  // fault on the product of unit 1's MAC, which only X uses, shows only when unit 3 copies
  // X's slot 1, which its start reaches in the epochs of rotation 4 alone. The loop starts
  // early in an epoch of rotation 5, so the fault must be found about five epochs later and
  // within NUM_UNITS epochs of the start.
  task automatic test_dup_dd1_rotation();
    pg_program prog;
    dup_review_regs_t regs;
    dup_review_expect_t expected;
    bit ok;
    int loop_entry;
    int x_index;
    int y_index;
    int first_loop_issue;
    longint unsigned start_cycle;
    longint unsigned detect_cycle;
    longint unsigned earliest;
    longint unsigned latest;
    bit [31:0] value;
    watchdog_limit = 60000;
    if (NUM_UNITS != 6 || views[0].ops[3] != 3'b111 || !views[0].ops[1][OPS_MAC]) begin
      fail("dup_dd1_rotation needs the default build: six units, a MAC on unit 1 and every operator on unit 3");
      return;
    end
    dup_review_setup();

    // setup, then the loop at its own entry
    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{2, 3, 5, 10, 11, 12, 13, 14, 15},
                        '{DATA_DST, STORE_AREA, 3200, 3, 'h10, 'h123, 'h456, 'h789, 'h2A});
    prog.finish();
    loop_entry = prog.size();
    void'(prog.add1(enc_loopr(0, 5, 4)));
    prog.nops(2);
    x_index = dup_review_bundle(prog, '{0, 1, 2, 4, 5},
                                '{enc_add(20, 12, 13), enc_mac(1, 10, 11, 0), enc_sub(21, 14, 12), enc_ldw(22, 2, 0),
                                  enc_add(23, 13, 14)});
    y_index = dup_review_bundle(prog, '{0, 1, 2, 4, 5},
                                '{enc_xor_(24, 12, 14), enc_add(25, 13, 15), enc_mac(2, 12, 13, 0), enc_stw(20, 3, 0),
                                  enc_addi(26, 26, 1)});
    prog.nops(3);
    void'(dup_review_bundle(prog, '{2}, '{enc_accrd(30, 2, 0, 0, 0)}));
    prog.nops(2);
    dup_review_store_results(prog, 3, '{20, 21, 22, 23, 24, 25, 26, 30});
    prog.finish();
    prog.print("dup_dd1_rotation");
    dup_review_one_task(prog, 0, 32'hDD10);

    // a1 holds the faulty MAC's sums
    u_plant.stuck_operator(0, 1, `PG_OPERATOR_MAC, DUP_REVIEW_PRODUCT_BIT, 40'h0, MAC_NETS_PRODUCT);
    skip_accs[0][1] = 1'b1;
    dup_review_allow_mismatch(0, 1);
    dup_review_watch[0][x_index] = 1'b1;
    dup_review_watch_unit[0] = 1;
    dup_review_watch_operator[0] = `PG_OPERATOR_MAC;

    dup_review_prepare();
    dup_review_set_ctrl(0, 2'b01);
    reg_write(`PG_REG_IRQ_ENABLE, DUP_REVIEW_IRQ_BIT);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;
    dup_review_wait_halted(0, 20000, "setup", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "setup");
    check(irq_host === 1'b0, "irq_host high before the loop ran: a mismatch in the setup bundles");

    // the loop starts a few cycles into an epoch of rotation 5
    first_loop_issue = dup_review_issues[0].size();
    dup_review_wait_epoch(5, 8);
    start_cycle = pg_tb_pkg::cycle;
    dup_review_start(0, loop_entry);
    while (irq_host !== 1'b1 && pg_tb_pkg::cycle - start_cycle < (NUM_UNITS + 1) * DUP_REVIEW_EPOCH) @(posedge clk);
    detect_cycle = pg_tb_pkg::cycle;
    check(irq_host === 1'b1, $sformatf("no duplicate mismatch within %0d cycles of the loop's start",
                                       (NUM_UNITS + 1) * DUP_REVIEW_EPOCH));
    dup_review_wait_halted(0, 20000, "loop", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "loop");

    // first X that may or must see rotation 4
    earliest = 0;
    latest = 0;
    for (int index = first_loop_issue; index < dup_review_issues[0].size(); index++) begin
      int rotations[$];
      if (dup_review_issues[0][index].pc != x_index) continue;
      dup_review_rotations(dup_review_issues[0][index].cycle, DUP_REVIEW_SLACK, rotations);
      if (earliest == 0 && (rotations[0] == 4 || rotations[rotations.size()-1] == 4))
        earliest = dup_review_issues[0][index].cycle;
      if (latest == 0 && rotations.size() == 1 && rotations[0] == 4) latest = dup_review_issues[0][index].cycle;
    end
    check(earliest != 0 && latest != 0, "no issue of X in an epoch of rotation 4");
    if (irq_host === 1'b1 && earliest != 0 && latest != 0) begin
      note($sformatf("loop started at cycle %0d, X first in rotation 4 at %0d to %0d, irq_host at %0d", start_cycle,
                     earliest, latest, detect_cycle));
      check(detect_cycle >= earliest + 2 && detect_cycle <= latest + 12,
            $sformatf("mismatch seen at cycle %0d, the rule puts X's first copy on unit 3 at cycles %0d to %0d",
                      detect_cycle, earliest, latest));
      check(detect_cycle - start_cycle <= NUM_UNITS * DUP_REVIEW_EPOCH + 40,
            $sformatf("mismatch seen %0d cycles after the loop's start, more than NUM_UNITS epochs",
                      detect_cycle - start_cycle));
    end

    // report registers
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%08h, written 0x1", regs.ctrl));
    check(regs.status[1:0] == 2'b01, $sformatf("DUP_STATUS 0x%0h, expected MISMATCH alone", regs.status));
    check((regs.record & DUP_REVIEW_RECORD_FIELDS) == dup_review_record(x_index, 1, 3, `PG_OPERATOR_MAC),
          $sformatf("DUP_RECORD %s, expected bundle %0d, primary 1, duplicate 3, MAC",
                    dup_review_record_text(regs.record), x_index));
    check(regs.suspect == (dup_review_bit(1, `PG_OPERATOR_MAC) | dup_review_bit(3, `PG_OPERATOR_MAC)),
          $sformatf("DUP_SUSPECT 0x%06h, expected the MACs of units 1 and 3", regs.suspect));
    dup_review_predict(0, images[0].bundles, 0, expected);
    check(regs.mismatches >= expected.watched_min && regs.mismatches <= expected.watched_max,
          $sformatf("DUP_MISMATCHES %0d, the rule copies X's MAC %0d to %0d times", regs.mismatches,
                    expected.watched_min, expected.watched_max));
    dup_review_check_choice(0, images[0].bundles, regs, "end of the loop");
    dup_review_expect_checker(0, regs.pairs, "end of the loop");
    check(dup_review_event_cycles[0].size() == 1, $sformatf("%0d duplicate-mismatch events, expected one",
                                                            dup_review_event_cycles[0].size()));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[7:0] == 8'h85, $sformatf("IRQ_STATUS 0x%02h, expected boot done, all tasks ended and bit 7", value));
    reg_read(`PG_REG_IRQ_PENDING, value);
    check(value == (DUP_REVIEW_PENDING_BIT | (32'h1 << `PG_IRQ_SRC_BOOT_DONE) | (32'h1 << `PG_IRQ_SRC_TASKS_END)),
          $sformatf("IRQ_PENDING 0x%08h, expected sources 16, 18 and 25", value));
    reg_read(repair_reg(0, `PG_REP_FMAP_OP), value);
    check(value == 0, $sformatf("FMAP_OP 0x%08h after detection, which never writes the fault map", value));
    compare_all();
  endtask

  // DD-2: a FIR-shaped loop. F holds four MACs, a load on unit 4 and a store, so it never
  // copies. G holds four MACs and an ADDI on unit 5 with unit 4 idle, and unit 4 starts at
  // the ADDI in the epochs of rotations 0 and 1, where the multi-cycle rule refuses it after
  // F's load. The loop starts at an epoch of rotation 0 and runs past six epochs, so the
  // rotation must move on to the MACs, whatever ID refused.
  task automatic test_dup_dd2_fir();
    pg_program prog;
    dup_review_regs_t regs;
    dup_review_expect_t expected;
    bit ok;
    int loop_entry;
    int f_index;
    int g_index;
    int first_loop_issue;
    bit [31:0] loop_pairs;
    bit [31:0] macs;
    watchdog_limit = 60000;
    if (NUM_UNITS != 6 || views[0].ops[4] != 3'b101 || !views[0].ops[3][OPS_MAC] || !views[0].ops[0][OPS_MAC]) begin
      fail("dup_dd2_fir needs the default build: six units with a MAC on each and no shifter on unit 4");
      return;
    end
    dup_review_setup();

    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{2, 3, 5, 10, 11, 12, 13, 14, 15, 16, 17},
                        '{DATA_DST, STORE_AREA, 3200, 'h31, 'h7F, 'h1234, 'h55, 'h2F0, 'h9, 'h4444, 'h3});
    prog.finish();
    loop_entry = prog.size();
    void'(prog.add1(enc_loopr(0, 5, 4)));
    prog.nops(2);
    f_index = dup_review_bundle(prog, '{0, 1, 2, 3, 4, 5},
                                '{enc_mac(0, 10, 11, 0), enc_mac(1, 12, 13, 0), enc_mac(2, 14, 15, 0),
                                  enc_mac(3, 16, 17, 0), enc_ldw(20, 2, 0), enc_stw(2, 3, 4)});
    g_index = dup_review_bundle(prog, '{0, 1, 2, 3, 5},
                                '{enc_mac(0, 11, 12, 1), enc_mac(1, 13, 14, 2), enc_mac(2, 15, 16, 3),
                                  enc_mac(3, 17, 10, 4), enc_addi(2, 2, 16)});
    prog.nops(3);
    void'(dup_review_bundle(prog, '{0, 1, 2, 3},
                            '{enc_accrd(30, 0, 0, 0, 0), enc_accrd(31, 1, 4, 1, 0), enc_accrd(32, 2, 8, 0, 1),
                              enc_accrd(33, 3, 2, 1, 1)}));
    prog.nops(2);
    dup_review_store_results(prog, 3, '{20, 2, 30, 31, 32, 33});
    prog.finish();
    prog.print("dup_dd2_fir");
    dup_review_one_task(prog, 0, 32'hDD20);

    dup_review_prepare();
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;
    dup_review_wait_halted(0, 20000, "setup", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "setup");
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%08h, written 0x1", regs.ctrl));
    dup_review_check_clean(0, regs, "setup");
    dup_review_check_choice(0, images[0].bundles, regs, "setup");
    first_loop_issue = dup_review_issues[0].size();

    // start in an epoch of rotation 0, where G's only pick is the refused ADDI
    dup_review_wait_epoch(0, 8);
    dup_review_start(0, loop_entry);
    loop_pairs = regs.pairs;
    dup_review_wait_halted(0, 20000, "loop", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "loop");

    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%08h, written 0x1", regs.ctrl));
    dup_review_check_clean(0, regs, "FIR loop");
    loop_pairs = regs.pairs - loop_pairs;
    check(loop_pairs > 0, "no compared pair from the loop's part of the run");
    dup_review_predict(0, images[0].bundles, first_loop_issue, expected);
    note($sformatf("loop: %0d pairs, the rule gives %0d to %0d", loop_pairs, expected.pairs_min, expected.pairs_max));
    check(expected.pairs_min > 0, "test bug: the choice rule gives the loop no pair");
    macs = dup_review_bit(4, `PG_OPERATOR_MAC);
    for (int unit = 0; unit < 4; unit++) macs |= dup_review_bit(unit, `PG_OPERATOR_MAC);
    check((regs.participants & macs) == macs,
          $sformatf("DUP_PARTICIPANTS 0x%06h lacks the MACs 0x%06h (units 0 to 3, and unit 4 as the duplicate)",
                    regs.participants, macs & ~regs.participants));
    check((expected.participants_must & macs) == macs,
          $sformatf("test bug: the choice rule does not copy every MAC of the loop (0x%06h)",
                    expected.participants_must));
    dup_review_check_choice(0, images[0].bundles, regs, "end of the loop");
    dup_review_expect_checker(0, regs.pairs, "end of the loop");
    check(dup_review_event_cycles[0].size() == 0, "duplicate-mismatch event without a fault");
    compare_all();
  endtask

  // DD-3: a permanent field fault in unit 1's ALU. In every pass unit 1 copies P's OR, whose
  // result has bit 30 set, and executes Q's add as a primary. Source 25 is routed to the
  // core's own task, whose handler logs and returns. The handler must run exactly once, the
  // task must end, and only Q's destination, which the faulty ALU writes, may differ from the
  // model.
  task automatic test_dup_dd3_irq_once();
    pg_program prog;
    dup_review_regs_t regs;
    dup_review_expect_t expected;
    int loop_index;
    int p_index;
    int q_index;
    bit ok;
    bit [31:0] value;
    watchdog_limit = 30000;
    dup_review_setup();
    irq_reference_clear();
    for (int source = 0; source < IRQ_SOURCES; source++) irq_boot_routes[source] = '0;

    prog = new(views[0]);
    irq_program_start(prog);
    prog.load_constants('{1, 12, 14}, '{STORE_AREA, 'h5, 'h7});
    void'(dup_review_bundle(prog, '{0}, '{enc_movi(10, 1)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_shli(10, 10, 30)}));
    prog.nops(2);
    loop_index = prog.add1(enc_loop(0, 300, 4));
    prog.nops(2);
    p_index = dup_review_bundle(prog, '{0}, '{enc_or_(20, 10, 12)});
    q_index = dup_review_bundle(prog, '{0, 1}, '{enc_addi(22, 22, 1), enc_add(21, 10, 14)});
    prog.nops(2);
    dup_review_store_results(prog, 1, '{20, 22});
    prog.finish();
    irq_vbase[0] = irq_add_vectors(prog, DUP_REVIEW_PENDING_BIT);
    prog.print("dup_dd3_irq_once");
    dup_review_one_task(prog, 0, 32'hDD30);

    u_plant.stuck_operator(0, 1, `PG_OPERATOR_ALU, DUP_REVIEW_ALU_BIT, 40'h0);
    skip_regs[0][21] = 1'b1;
    dup_review_allow_mismatch(0, 1);
    dup_review_watch[0][p_index] = 1'b1;
    dup_review_watch[0][q_index] = 1'b1;
    dup_review_watch_unit[0] = 1;
    dup_review_watch_operator[0] = `PG_OPERATOR_ALU;
    irq_expect_event(`PG_IRQ_SRC_DUP);

    dup_review_prepare();
    irq_set_vbase();
    irq_route_write(`PG_IRQ_SRC_DUP, 0, 1'b1, 3);
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;
    irq_finish_run(DUP_REVIEW_PENDING_BIT);

    // one take, one log entry
    check(irq_takes_seen[`PG_IRQ_SRC_DUP] == 1, $sformatf("source 25 taken %0d times, expected once",
                                                          irq_takes_seen[`PG_IRQ_SRC_DUP]));
    check(observed_irq_takes[0].size() == 1, $sformatf("core 0 took %0d interrupts, expected one",
                                                       observed_irq_takes[0].size()));
    check(model.regs(0, IRQ_PTR) == IRQ_LOG_BASE + 8,
          $sformatf("model's log pointer 0x%0h, expected one log entry", model.regs(0, IRQ_PTR)));
    check(dup_review_event_cycles[0].size() == 1, $sformatf("%0d duplicate-mismatch events, expected one",
                                                            dup_review_event_cycles[0].size()));

    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%08h, written 0x1", regs.ctrl));
    check(regs.status[1:0] == 2'b01, $sformatf("DUP_STATUS 0x%0h, expected MISMATCH alone", regs.status));
    check(regs.record[`PG_DUP_RECORD_VALID] && regs.record[`PG_DUP_RECORD_OPERATOR] == `PG_OPERATOR_ALU &&
          (regs.record[`PG_DUP_RECORD_PRIMARY] == 1 || regs.record[`PG_DUP_RECORD_DUPLICATE] == 1) &&
          (regs.record[`PG_DUP_RECORD_PC] == p_index || regs.record[`PG_DUP_RECORD_PC] == q_index),
          $sformatf("DUP_RECORD %s, expected an ALU pair of P or Q with unit 1", dup_review_record_text(regs.record)));
    check((regs.suspect & dup_review_bit(1, `PG_OPERATOR_ALU)) != 0 &&
          (regs.suspect & ~{NUM_UNITS{3'b001}}) == 0,
          $sformatf("DUP_SUSPECT 0x%06h, expected unit 1's ALU and ALUs only", regs.suspect));
    dup_review_predict(0, images[0].bundles, 0, expected);
    check(regs.mismatches >= expected.watched_min && regs.mismatches <= expected.watched_max,
          $sformatf("DUP_MISMATCHES %0d, the rule gives %0d to %0d pairs of P and Q with unit 1", regs.mismatches,
                    expected.watched_min, expected.watched_max));
    dup_review_check_choice(0, images[0].bundles, regs, "end of the task");
    dup_review_expect_checker(0, regs.pairs, "end of the task");
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[`PG_IRQ_STATUS_DUP], $sformatf("IRQ_STATUS 0x%02h without bit 7", value));
  endtask

  // DD-4: the heterogeneous build's core 1 has its only multiplier on unit 1. A field fault
  // on unit 1's operand-A mux is found by duplication. The host halts the core and runs
  // self-test, which marks the mux and every operator of unit 1, so DEFECT loses the MAC
  // class that task 1 needs. Recovery is then a new boot, which moves task 1 to core 2.
  task automatic test_dup_dd4_new_boot();
    pg_program prog;
    dup_review_regs_t regs;
    bit ok;
    bit [31:0] value;
    int n_index;
    longint unsigned start;
    watchdog_limit = 120000;
    if (NUM_CORES != 3 || views[1].units_with(CLASS_MAC) != 1 || views[1].nth_unit_with(CLASS_MAC, 0) != 1 ||
        !views[2].ops[1][OPS_MAC]) begin
      fail("dup_dd4_new_boot needs the heterogeneous build, whose core 1 has its one multiplier on unit 1");
      return;
    end
    repair_setup();
    dup_review_clear_settings();
    u_mem.set_backpressure(100);
    u_mem.set_latency(1, 1);

    // task 0: a short program without a multiply
    images.delete();
    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{1, 10, 11}, '{STORE_AREA, 'h321, 'h45});
    void'(prog.add2(enc_add(20, 10, 11), enc_sub(21, 10, 11)));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{20, 21});
    prog.finish();
    dup_review_one_task(prog, 0, 32'hDD40);

    // task 1: unit 1 copies N's add through its mux
    prog = new(views[1]);
    prog.init_state();
    prog.load_constants('{1, 5, 10, 11, 12, 13, 14, 15}, '{STORE_AREA, 3000, 'h123, 'h45, 'h6, 'h7, 'h20, 'h3});
    void'(prog.add1(enc_loopr(0, 5, 4)));
    prog.nops(2);
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_add(20, 12, 13), enc_mac(0, 10, 11, 0)}));
    n_index = dup_review_bundle(prog, '{0}, '{enc_add(21, 14, 15)});
    prog.nops(3);
    void'(dup_review_bundle(prog, '{1}, '{enc_accrd(22, 0, 0, 0, 0)}));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{20, 21, 22});
    prog.finish();
    prog.print("dup_dd4_new_boot, task 1");
    dup_review_one_task(prog, 1, 32'hDD41);
    check(images[1].req[`PG_REQ_MAC], "test bug: task 1 does not require the MAC class");

    // field fault and its diagnosis
    plant_mux(1, 1, `PG_OPERAND_A);
    dup_review_allow_mismatch(1, 1);

    // first boot, no self-test
    dup_review_prepare();
    dup_review_set_ctrl(1, 2'b01);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;

    // detection
    start = pg_tb_pkg::cycle;
    value = '0;
    while (!value[`PG_DUP_STATUS_MISMATCH] && pg_tb_pkg::cycle - start < 20000) begin
      reg_read(repair_reg(1, `PG_REP_DUP_STATUS), value);
      if (!value[`PG_DUP_STATUS_MISMATCH]) repeat (32) @(posedge clk);
    end
    check(value[1:0] == 2'b01, $sformatf("core 1 DUP_STATUS 0x%0h within 20000 cycles of release, expected MISMATCH",
                                         value));
    if (!value[`PG_DUP_STATUS_MISMATCH]) return;
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[`PG_IRQ_STATUS_DUP], $sformatf("IRQ_STATUS 0x%02h without bit 7 after the mismatch", value));
    reg_read(repair_reg(1, `PG_REP_FMAP_OP), value);
    check(value == 0, $sformatf("core 1 FMAP_OP 0x%08h after detection, which never writes the fault map", value));

    // recovery: halt, self-test, clear
    reg_write(core_reg(1, `PG_CORE_CTRL), 32'h2);
    dup_review_wait_halted(1, 2000, "halt of core 1", ok);
    if (!ok) return;
    dup_review_read(1, regs);
    check(regs.ctrl[1:0] == 2'b01 && regs.status[1:0] == 2'b01,
          $sformatf("core 1 DUP_CTRL 0x%0h DUP_STATUS 0x%0h after the halt", regs.ctrl, regs.status));
    check(regs.record[`PG_DUP_RECORD_VALID] &&
          (regs.record[`PG_DUP_RECORD_PRIMARY] == 1 || regs.record[`PG_DUP_RECORD_DUPLICATE] == 1),
          $sformatf("core 1 DUP_RECORD %s, expected a pair with unit 1", dup_review_record_text(regs.record)));
    check((regs.suspect & (7 << 3)) != 0, $sformatf("core 1 DUP_SUSPECT 0x%06h without an operator of unit 1",
                                                    regs.suspect));
    check(regs.mismatches > 0 && regs.pairs >= regs.mismatches && regs.participants != 0,
          $sformatf("core 1 DUP_MISMATCHES %0d, DUP_PAIRS %0d, DUP_PARTICIPANTS 0x%06h", regs.mismatches, regs.pairs,
                    regs.participants));
    dup_review_expect_checker(1, regs.pairs, "halt of core 1");
    dup_review_selftest(1, ok);
    if (!ok) return;
    check_diagnosis(1);
    reg_read(repair_reg(1, `PG_REP_DEFECT), value);
    check(value[`PG_DEFECT_DIAG_DONE] && !value[`PG_DEFECT_CLASS_MAC] && value[`PG_DEFECT_CLASS_ALU] &&
          value[`PG_DEFECT_CLASS_MEM],
          $sformatf("core 1 DEFECT 0x%03h after self-test, expected DIAG_DONE with the MAC class lost", value));
    dup_review_clear_report(1);

    // class lost: new boot
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(core_reg(core, `PG_CORE_STATE), value);
      check(value[5] && !value[4], $sformatf("core %0d STATE 0x%02h before the new boot, expected halted", core,
                                             value));
    end
    model = new(NUM_CORES, NUM_UNITS, NUM_REGS, UNIT_OPS_WIDE);
    model.repair_clear();
    install_tasks(TABLE_ADDR);
    for (int index = 0; index < images[1].data.size(); index++)
      model.dtcm_write32(1, images[1].data_dst + 4 * index, images[1].data[index]);
    foreach (images[task_index])
      model.set_task(task_index, task_word(task_index, 0), task_word(task_index, 1), task_word(task_index, 2),
                     task_word(task_index, 3), task_word(task_index, 4), task_word(task_index, 5),
                     task_word(task_index, 6));
    for (int core = 0; core < NUM_CORES; core++) begin
      model.repair_fmap_op[core] = expect_fmap_op[core];
      model.repair_fmap_mux[core] = expect_fmap_mux[core];
    end
    clear_observed();
    u_mem.clear_log();
    reg_write(`PG_REG_REPAIR_CFG, CFG_SELFTEST | CFG_REBIND);
    reg_write(`PG_REG_CTRL, 32'h1);
    start = pg_tb_pkg::cycle;
    value = 32'h2;
    while (value[1] && pg_tb_pkg::cycle - start < 200) reg_read(`PG_REG_STATUS, value);
    check(!value[1] && value[0], $sformatf("STATUS 0x%08h after CTRL.BOOT, expected BUSY with DONE cleared", value));
    model.boot_with_repair(images.size(), 1'b1);
    note($sformatf("model: %s", model.plan_summary()));
    check(model.plan_moved[1] && model.plan_task_host[1] == 2,
          $sformatf("model: task 1 not moved to core 2 (%s)", model.plan_summary()));
    for (int core = 0; core < NUM_CORES; core++)
      failed_cores[core] = model.plan_state[core] == int'(`PG_ST_REPAIR_FAILED) && !model.running[core];
    run_model();
    repair_wait_done(ok);
    if (!ok) return;
    repair_check_release();
    check_diagnosis(1);

    // BUNDLES counts both boots, so the issues seen since the new boot are compared instead
    compare_counts = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (model.core_task[core] < 0) continue;
      dup_review_wait_halted(core, 50000, "task end after the new boot", ok);
      if (!ok) return;
    end
    compare_destinations();
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
    for (int core = 0; core < NUM_CORES; core++)
      check(observed_issues[core] == model.bundles_executed[core],
            $sformatf("core %0d: %0d bundles issued after the new boot, model %0d", core, observed_issues[core],
                      model.bundles_executed[core]));
  endtask

  // recovery step 2
  task automatic dup_review_selftest(int core, output bit ok);
    bit [31:0] status;
    longint unsigned start;
    reg_write(repair_reg(core, `PG_REP_REPAIR_CTRL), 32'h1);
    start = pg_tb_pkg::cycle;
    ok = 0;
    status = '0;
    while (pg_tb_pkg::cycle - start < 100000) begin
      reg_read(repair_reg(core, `PG_REP_REPAIR_STATUS), status);
      if (!status[0] && status[1]) begin
        ok = 1;
        break;
      end
      repeat (64) @(posedge clk);
    end
    check(ok && status[3:0] == 4'b0010,
          $sformatf("core %0d REPAIR_STATUS 0x%0h after REPAIR_CTRL.SELFTEST, expected SELFTEST_DONE alone", core,
                    status));
  endtask

  // recovery step 3
  task automatic dup_review_clear_report(int core);
    bit [31:0] value;
    reg_write(`PG_REG_IRQ_PENDING, DUP_REVIEW_PENDING_BIT);
    reg_write(`PG_REG_IRQ_STATUS, DUP_REVIEW_IRQ_BIT);
    reg_write(repair_reg(core, `PG_REP_DUP_STATUS), 32'h1 << `PG_DUP_STATUS_MISMATCH);
    reg_read(`PG_REG_IRQ_PENDING, value);
    check(!value[`PG_IRQ_SRC_DUP], $sformatf("IRQ_PENDING 0x%08h: source 25 still pending after its clear", value));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(!value[`PG_IRQ_STATUS_DUP], $sformatf("IRQ_STATUS 0x%02h: bit 7 still set after its clear", value));
    reg_read(repair_reg(core, `PG_REP_DUP_STATUS), value);
    check(!value[`PG_DUP_STATUS_MISMATCH], $sformatf("core %0d DUP_STATUS 0x%0h after the clear of MISMATCH", core,
                                                     value));
    reg_read(repair_reg(core, `PG_REP_DUP_SUSPECT), value);
    check(value == 0, $sformatf("core %0d DUP_SUSPECT 0x%06h after the clear of MISMATCH", core, value));
  endtask

  // DD-5: A's primary sits on unit 1, whose ALU has a field fault, and B's duplicate on unit
  // 1, each alone in its bundle, with a loop of empty bundles between them. The task is run
  // again and again from A by CTRL.START, and each run clears MISMATCH with a direct host
  // write one cycle later than the run before, across the cycle of B's report. Before that
  // cycle the clear lets B set MISMATCH again, after it the clear wipes a flag that B found
  // set. A clear in the cycle itself must act like the first. The runs are cycle-exact,
  // which each checks by the cycles of A's event, so one offset of the sweep hits the cycle.
  localparam int DUP_REVIEW_GAP = 40;
  localparam int DUP_REVIEW_SWEEP = 8;

  task automatic dup_review_race_run(int run_entry, int a_index, int b_index, int b_unit, int clear_at,
                                     bit clear_early, output bit late, output bit ok, output longint unsigned offset_a,
                                     output longint unsigned offset_b);
    dup_review_regs_t previous;
    dup_review_regs_t after;
    longint unsigned issued;
    longint unsigned answered;
    longint unsigned start;
    int events_before;
    bit [31:0] irq_status;
    bit [31:0] pending;
    bit [31:0] record_b;
    string when;
    when = clear_early ? "calibration run" : $sformatf("clear at +%0d", clear_at);
    ok = 0;
    late = 0;
    offset_a = 0;
    offset_b = 0;

    // clean report
    dup_review_clear_report(0);
    dup_review_read(0, previous);
    check(previous.ctrl[1:0] == 2'b01 && previous.status[1:0] == 2'b00 && previous.suspect == 0 &&
          previous.record[`PG_DUP_RECORD_VALID] && previous.participants != 0,
          $sformatf({"%s, before: DUP_CTRL 0x%0h, DUP_STATUS 0x%0h, DUP_SUSPECT 0x%06h, DUP_RECORD %s, ",
                     "DUP_PARTICIPANTS 0x%06h"}, when, previous.ctrl, previous.status, previous.suspect,
                    dup_review_record_text(previous.record), previous.participants));
    events_before = dup_review_event_cycles[0].size();

    // START, IRQ clears after A, MISMATCH clear
    @(posedge clk);
    dup_review_direct_write(core_reg(0, `PG_CORE_CTRL), 32'h1, issued, start);
    model.debug_start(0);
    model.fw_core_halted[0] = 1'b0;
    dup_review_wait_until(start + 30);
    dup_review_direct_write(`PG_REG_IRQ_STATUS, DUP_REVIEW_IRQ_BIT, issued, answered);
    dup_review_direct_write(`PG_REG_IRQ_PENDING, DUP_REVIEW_PENDING_BIT, issued, answered);
    if (clear_early) begin
      dup_review_direct_write(repair_reg(0, `PG_REP_DUP_STATUS), 32'h1, issued, answered);
    end else begin
      dup_review_wait_until(start + clear_at);
      dup_review_direct_write(repair_reg(0, `PG_REP_DUP_STATUS), 32'h1, issued, answered);
    end
    u_host.direct_idle();
    dup_review_wait_halted(0, 5000, when, ok);
    if (!ok) return;
    dup_review_sync(0, 1, when);

    // events
    check(dup_review_event_cycles[0].size() > events_before, $sformatf("%s: no event for A", when));
    if (dup_review_event_cycles[0].size() <= events_before) begin
      ok = 0;
      return;
    end
    offset_a = dup_review_event_cycles[0][events_before] - start;
    if (dup_review_event_cycles[0].size() > events_before + 1)
      offset_b = dup_review_event_cycles[0][events_before+1] - start;

    dup_review_read(0, after);
    reg_read(`PG_REG_IRQ_STATUS, irq_status);
    reg_read(`PG_REG_IRQ_PENDING, pending);
    check(after.ctrl[1:0] == 2'b01, $sformatf("%s: DUP_CTRL 0x%0h", when, after.ctrl));
    check(after.mismatches - previous.mismatches == NUM_UNITS,
          $sformatf("%s: %0d mismatches in the run, expected %0d from A and one from B", when,
                    after.mismatches - previous.mismatches, NUM_UNITS));
    check(after.pairs - previous.pairs == 2 * (NUM_UNITS - 1),
          $sformatf("%s: %0d pairs in the run, expected %0d, every other unit copying A and B", when,
                    after.pairs - previous.pairs, 2 * (NUM_UNITS - 1)));
    record_b = dup_review_record(b_index, b_unit, 1, `PG_OPERATOR_ALU);
    if (after.status[`PG_DUP_STATUS_MISMATCH] && (after.record & DUP_REVIEW_RECORD_FIELDS) == record_b) begin
      // B reported as with MISMATCH clear
      check(after.status[1:0] == 2'b01 && after.suspect == (dup_review_bit(1, 0) | dup_review_bit(b_unit, 0)) &&
            irq_status[`PG_IRQ_STATUS_DUP] && pending[`PG_IRQ_SRC_DUP] &&
            dup_review_event_cycles[0].size() == events_before + 2,
            $sformatf({"%s: record names B, but DUP_STATUS 0x%0h, DUP_SUSPECT 0x%06h, IRQ_STATUS bit 7 %0d, ",
                       "source 25 %0d, %0d events"}, when, after.status, after.suspect,
                      irq_status[`PG_IRQ_STATUS_DUP], pending[`PG_IRQ_SRC_DUP],
                      dup_review_event_cycles[0].size() - events_before));
      late = 0;
    end else if (!after.status[`PG_DUP_STATUS_MISMATCH] &&
                 (after.record & DUP_REVIEW_RECORD_FIELDS) == dup_review_record(a_index, 1, 0, `PG_OPERATOR_ALU)) begin
      // the clear came after B's report, which found MISMATCH set
      check(after.status[1:0] == 2'b00 && after.suspect == 0 && !irq_status[`PG_IRQ_STATUS_DUP] &&
            !pending[`PG_IRQ_SRC_DUP] && dup_review_event_cycles[0].size() == events_before + 1,
            $sformatf({"%s: clear after B, but DUP_STATUS 0x%0h, DUP_SUSPECT 0x%06h, IRQ_STATUS bit 7 %0d, ",
                       "source 25 %0d, %0d events"}, when, after.status, after.suspect,
                      irq_status[`PG_IRQ_STATUS_DUP], pending[`PG_IRQ_SRC_DUP],
                      dup_review_event_cycles[0].size() - events_before));
      late = 1;
    end else begin
      fail($sformatf("%s: DUP_STATUS 0x%0h, DUP_RECORD %s, %0d events: B's report was lost to the clear", when,
                     after.status, dup_review_record_text(after.record),
                     dup_review_event_cycles[0].size() - events_before));
      ok = 0;
    end
  endtask

  task automatic test_dup_dd5_clear_race();
    pg_program prog;
    dup_review_regs_t regs;
    bit ok;
    bit late;
    int run_entry;
    int a_index;
    int b_index;
    int b_unit;
    int loop_index;
    int early_runs;
    int late_runs;
    bit order_kept;
    longint unsigned offset_a;
    longint unsigned offset_b;
    longint unsigned calibrated_a;
    longint unsigned calibrated_b;
    bit [31:0] value;
    watchdog_limit = 40000;
    dup_review_setup();
    b_unit = (NUM_UNITS > 2) ? 2 : 0;

    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{11, 12}, '{1, 2});
    void'(dup_review_bundle(prog, '{0}, '{enc_movi(10, 1)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_shli(10, 10, 30)}));
    prog.nops(2);
    run_entry = prog.size();
    prog.nops(4);
    a_index = dup_review_bundle(prog, '{1}, '{enc_add(20, 10, 11)});
    loop_index = prog.add1(enc_loop(0, DUP_REVIEW_GAP, 4));
    prog.nops(4);
    b_index = dup_review_bundle(prog, '{b_unit}, '{enc_add(21, 10, 12)});
    prog.nops(6);
    prog.finish();
    prog.print("dup_dd5_clear_race");
    dup_review_one_task(prog, 0, 32'hDD50);

    // r20 comes from the faulty ALU
    u_plant.stuck_operator(0, 1, `PG_OPERATOR_ALU, DUP_REVIEW_ALU_BIT, 40'h0);
    skip_regs[0][20] = 1'b1;
    dup_review_allow_mismatch(0, 1);

    dup_review_prepare();
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;
    dup_review_wait_halted(0, 20000, "first run", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "first run");

    // first run, B behind A
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("first run: DUP_CTRL 0x%0h", regs.ctrl));
    check(regs.status[1:0] == 2'b01 &&
          (regs.record & DUP_REVIEW_RECORD_FIELDS) == dup_review_record(a_index, 1, 0, `PG_OPERATOR_ALU),
          $sformatf("first run: DUP_STATUS 0x%0h, DUP_RECORD %s, expected A's pair with duplicate unit 0", regs.status,
                    dup_review_record_text(regs.record)));
    check(regs.suspect == {NUM_UNITS{3'b001}}, $sformatf("first run: DUP_SUSPECT 0x%06h, expected every unit's ALU",
                                                          regs.suspect));
    check(regs.mismatches == NUM_UNITS, $sformatf("first run: DUP_MISMATCHES %0d, expected %0d", regs.mismatches,
                                                  NUM_UNITS));
    check(dup_review_event_cycles[0].size() == 1, $sformatf("first run: %0d events, expected one",
                                                            dup_review_event_cycles[0].size()));
    dup_review_check_choice(0, images[0].bundles, regs, "first run");
    reg_write(core_reg(0, `PG_CORE_ENTRY), 32'(run_entry));
    model.reg_write32(int'(core_reg(0, `PG_CORE_ENTRY)), 32'(run_entry));

    // calibration, clear long before B
    dup_review_race_run(run_entry, a_index, b_index, b_unit, 0, 1, late, ok, calibrated_a, calibrated_b);
    if (!ok) return;
    check(!late && calibrated_b > calibrated_a, $sformatf("calibration: B's event %0d cycles after START, A's %0d",
                                                         calibrated_b, calibrated_a));
    note($sformatf("A reports %0d cycles and B %0d cycles after START's answer", calibrated_a, calibrated_b));

    // sweep, one cycle per run
    early_runs = 0;
    late_runs = 0;
    order_kept = 1;
    for (int offset = -DUP_REVIEW_SWEEP; offset <= DUP_REVIEW_SWEEP; offset++) begin
      dup_review_race_run(run_entry, a_index, b_index, b_unit, int'(calibrated_b) + offset - 1, 0, late, ok, offset_a,
                          offset_b);
      if (!ok) return;
      check(offset_a == calibrated_a, $sformatf("clear at %0d: A reported %0d cycles after START, %0d in calibration",
                                                offset, offset_a, calibrated_a));
      if (!late)
        check(offset_b == calibrated_b, $sformatf("clear at %0d: B reported %0d cycles after START, %0d in calibration",
                                                  offset, offset_b, calibrated_b));
      if (late) late_runs++;
      else if (late_runs > 0) order_kept = 0;
      else early_runs++;
    end
    note($sformatf("sweep: %0d runs with the clear before or at B's report, %0d after it", early_runs, late_runs));
    check(early_runs > 0 && late_runs > 0,
          "the sweep did not reach from clears before B's report to clears after it, so it may have missed its cycle");
    check(order_kept, "a clear before B's report behaved like one after it, or the other way round");
    dup_review_read(0, regs);
    dup_review_check_choice(0, images[0].bundles, regs, "end of the sweep");
    dup_review_expect_checker(0, regs.pairs, "end of the sweep");
    reg_read(repair_reg(0, `PG_REP_FMAP_OP), value);
    check(value == 0, $sformatf("FMAP_OP 0x%08h after the sweep, which never writes the fault map", value));
    compare_all();
  endtask

  // Recovery on the default build: a field fault on unit 2's ALU is found by duplication,
  // the host halts core 0, runs self-test, clears the report, rebinds the program and starts
  // the task again. The rerun must equal the model, and the new map must name the operator.
  task automatic test_dup_recovery();
    pg_program prog;
    dup_review_regs_t regs;
    bit ok;
    bit [31:0] value;
    bit [31:0] mismatches;
    bit [31:0] pairs;
    longint unsigned start;
    watchdog_limit = 80000;
    if (NUM_UNITS < 4 || !views[0].ops[2][OPS_ALU]) begin
      fail("dup_recovery needs four units and an ALU on unit 2");
      return;
    end
    repair_setup();
    dup_review_clear_settings();
    u_mem.set_backpressure(100);
    u_mem.set_latency(1, 1);

    // stores only after the loop, which the first run never leaves
    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{1, 5, 10, 11, 12, 13, 14}, '{STORE_AREA, 2000, 'h21, 'h42, 'h100, 'h3, 'h7});
    void'(prog.add1(enc_loopr(0, 5, 4)));
    prog.nops(2);
    void'(dup_review_bundle(prog, '{0, 2}, '{enc_add(21, 12, 13), enc_add(20, 10, 11)}));
    void'(dup_review_bundle(prog, '{0, 1, NUM_UNITS - 1}, '{enc_addi(22, 22, 3), enc_mac(0, 13, 14, 0),
                                                           enc_xor_(23, 20, 21)}));
    prog.nops(3);
    void'(dup_review_bundle(prog, '{1}, '{enc_accrd(24, 0, 0, 0, 0)}));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{20, 21, 22, 23, 24});
    prog.finish();
    prog.print("dup_recovery");
    dup_review_one_task(prog, 0, 32'hDE00);

    plant_operator(0, 2, `PG_OPERATOR_ALU);
    dup_review_allow_mismatch(0, 1);

    dup_review_prepare();
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;

    // detect
    start = pg_tb_pkg::cycle;
    value = '0;
    while (!value[`PG_DUP_STATUS_MISMATCH] && pg_tb_pkg::cycle - start < 20000) begin
      reg_read(repair_reg(0, `PG_REP_DUP_STATUS), value);
      if (!value[`PG_DUP_STATUS_MISMATCH]) repeat (32) @(posedge clk);
    end
    check(value[1:0] == 2'b01, $sformatf("DUP_STATUS 0x%0h within 20000 cycles of release, expected MISMATCH", value));
    if (!value[`PG_DUP_STATUS_MISMATCH]) return;

    // 1: halt
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h2);
    dup_review_wait_halted(0, 2000, "halt after the mismatch", ok);
    if (!ok) return;
    dup_review_sync(0, 0, "halt after the mismatch");
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01 && regs.status[1:0] == 2'b01,
          $sformatf("after the halt: DUP_CTRL 0x%0h DUP_STATUS 0x%0h", regs.ctrl, regs.status));
    check(regs.record[`PG_DUP_RECORD_VALID] && regs.record[`PG_DUP_RECORD_OPERATOR] == `PG_OPERATOR_ALU &&
          (regs.record[`PG_DUP_RECORD_PRIMARY] == 2 || regs.record[`PG_DUP_RECORD_DUPLICATE] == 2),
          $sformatf("DUP_RECORD %s, expected an ALU pair with unit 2", dup_review_record_text(regs.record)));
    check((regs.suspect & dup_review_bit(2, `PG_OPERATOR_ALU)) != 0 && (regs.suspect & ~{NUM_UNITS{3'b001}}) == 0,
          $sformatf("DUP_SUSPECT 0x%06h, expected unit 2's ALU among ALUs only", regs.suspect));
    check(regs.mismatches > 0 && regs.pairs > regs.mismatches && (regs.participants & dup_review_bit(2, 0)) != 0,
          $sformatf("DUP_MISMATCHES %0d, DUP_PAIRS %0d, DUP_PARTICIPANTS 0x%06h", regs.mismatches, regs.pairs,
                    regs.participants));
    reg_read(repair_reg(0, `PG_REP_FMAP_OP), value);
    check(value == 0, $sformatf("FMAP_OP 0x%08h after detection, which never writes the fault map", value));

    // 2: self-test
    dup_review_selftest(0, ok);
    if (!ok) return;
    check_diagnosis(0);
    model.set_fault_map(0, expect_fmap_op[0], expect_fmap_mux[0]);

    // 3: clear the report
    dup_review_clear_report(0);
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01 && regs.status[1:0] == 2'b00 && regs.suspect == 0 &&
          regs.record[`PG_DUP_RECORD_VALID] && regs.participants != 0,
          $sformatf({"after the clear: DUP_CTRL 0x%0h, DUP_STATUS 0x%0h, DUP_SUSPECT 0x%06h, DUP_RECORD %s, ",
                     "DUP_PARTICIPANTS 0x%06h"}, regs.ctrl, regs.status, regs.suspect,
                    dup_review_record_text(regs.record), regs.participants));
    mismatches = regs.mismatches;
    pairs = regs.pairs;

    // 4: classes healthy, rebind and start
    reg_read(repair_reg(0, `PG_REP_DEFECT), value);
    check(value[`PG_DEFECT_DIAG_DONE] && (value[3:0] & images[0].req) == images[0].req,
          $sformatf("DEFECT 0x%03h after self-test, the task needs classes 0x%0h", value, images[0].req));
    reg_write(repair_reg(0, `PG_REP_REBIND_LEN), 32'(images[0].bundles.size()));
    reg_write(repair_reg(0, `PG_REP_REPAIR_CTRL), 32'h2);
    start = pg_tb_pkg::cycle;
    value = 32'h1;
    while (value[0] && pg_tb_pkg::cycle - start < 50000) begin
      repeat (64) @(posedge clk);
      reg_read(repair_reg(0, `PG_REP_REPAIR_STATUS), value);
    end
    check(value[3:0] == 4'b0100, $sformatf("REPAIR_STATUS 0x%0h after REPAIR_CTRL.REBIND, expected REBIND_DONE alone",
                                           value));
    for (int r = 0; r < NUM_REGS; r++) begin
      observed_regs[0][r].delete();
      model.reg_writes[0][r].delete();
      model.reg_write_known[0][r].delete();
    end
    for (int p = 0; p < 8; p++) begin
      observed_preds[0][p].delete();
      model.pred_writes[0][p].delete();
    end
    for (int a = 0; a < 4; a++) begin
      observed_accs[0][a].delete();
      model.acc_writes[0][a].delete();
    end
    dup_review_start(0, 0);
    dup_review_wait_halted(0, 50000, "rerun", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "rerun");

    // rerun without mismatch
    dup_review_read(0, regs);
    check(regs.status[1:0] == 2'b00 && regs.mismatches == mismatches && regs.suspect == 0,
          $sformatf("rerun: DUP_STATUS 0x%0h, DUP_MISMATCHES %0d (%0d before), DUP_SUSPECT 0x%06h", regs.status,
                    regs.mismatches, mismatches, regs.suspect));
    check(regs.pairs > pairs, $sformatf("rerun: DUP_PAIRS %0d, %0d before, no pair compared", regs.pairs, pairs));
    check((regs.record & DUP_REVIEW_RECORD_FIELDS) != 0 && regs.ctrl[1:0] == 2'b01,
          $sformatf("rerun: DUP_RECORD %s, DUP_CTRL 0x%0h", dup_review_record_text(regs.record), regs.ctrl));
    check((regs.participants & dup_review_bit(2, 0)) != 0, $sformatf("DUP_PARTICIPANTS 0x%06h", regs.participants));
    dup_review_expect_checker(0, regs.pairs, "rerun");
    reg_read(repair_reg(0, `PG_REP_FMAP_OP), value);
    check(value == dup_review_bit(2, `PG_OPERATOR_ALU),
          $sformatf("FMAP_OP 0x%08h after the rerun, expected unit 2's ALU", value));
    compare_all();
  endtask

  // Duplicates beside a reroute and a split, and in flight across bank-conflict, merge and
  // remote holds, under a host-written map that marks the ALUs of units 1 and 2. Each pair
  // must be compared once, so DUP_PAIRS equals the checker's prediction and the choice rule.
  task automatic test_dup_holds();
    pg_program prog;
    dup_review_regs_t regs;
    bit ok;
    bit [31:0] value;
    int low;
    int high;
    int mac_unit;
    int shift_unit;
    watchdog_limit = 30000;
    if (NUM_UNITS < 4 || !views[0].ops[0][OPS_ALU] || !views[0].ops[0][OPS_SHIFT] || !views[0].ops[0][OPS_MAC]) begin
      fail("dup_holds needs four units and every operator on unit 0");
      return;
    end
    dup_review_setup();
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    mac_unit = 0;
    shift_unit = 0;
    for (int unit = NUM_UNITS - 3; unit >= 2; unit--) if (views[0].ops[unit][OPS_SHIFT]) shift_unit = unit;

    fault_sets_empty(0);
    fault_sets[0].add_operator(1, `PG_OPERATOR_ALU);
    fault_sets[0].add_operator(2, `PG_OPERATOR_ALU);
    dup_review_fmap_op[0] = fault_sets[0].fmap_op;
    u_plant.clear();
    u_mem.set_backpressure(30);
    u_mem.set_latency(4, 8);

    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{1, 2, 3, 5, 10, 11, 12, 13, 14},
                        '{STORE_AREA, DATA_DST, SCRATCH_AREA, 12, 'h31, 'h1F00, 'h72, 'h5, 'h1234});
    void'(prog.add1(enc_loopr(0, 5, 11)));
    prog.nops(2);
    // reroute
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_mac(0, 10, 11, 0), enc_add(20, 12, 13)}));
    // reroute and split
    void'(dup_review_bundle(prog, '{0, 1, 2}, '{enc_add(21, 10, 14), enc_add(22, 11, 12), enc_sub(23, 14, 13)}));
    // bank conflict
    void'(dup_review_bundle(prog, '{0, low, high}, '{enc_mac(1, 12, 13, 0), enc_ldw(24, 2, 0), enc_ldw(25, 2, 16)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_shli(26, 10, 3)}));
    // byte store merge, then a load of its word
    void'(dup_review_bundle(prog, '{0, low}, '{enc_addi(27, 27, 5), enc_stb(10, 1, 64 + 1)}));
    void'(dup_review_bundle(prog, '{0, 1, high}, '{enc_mac(2, 10, 14, 0), enc_mac(3, 11, 13, 0), enc_ldw(15, 1, 64)}));
    // remote load
    void'(dup_review_bundle(prog, '{shift_unit, high}, '{enc_srai(28, 14, 2), enc_ldw(29, 3, 0)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_add(30, 10, 13)}));
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_or_(31, 12, 14), enc_mac(0, 12, 12, 0)}));
    prog.nops(3);
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_accrd(16, 0, 0, 0, 0), enc_accrd(17, 1, 0, 0, 0)}));
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_accrd(18, 2, 0, 0, 0), enc_accrd(19, 3, 0, 0, 0)}));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31});
    prog.finish();
    prog.print("dup_holds");
    dup_review_one_task(prog, 0, 32'hD0D0);
    ext_write32(SCRATCH_AREA, 32'h0BAD_CAFE);

    dup_review_prepare();
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;

    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%08h, written 0x1", regs.ctrl));
    dup_review_check_clean(0, regs, "holds");
    dup_review_check_choice(0, images[0].bundles, regs, "holds");
    dup_review_expect_checker(0, regs.pairs, "holds");
    check((regs.participants & (dup_review_bit(1, `PG_OPERATOR_ALU) | dup_review_bit(2, `PG_OPERATOR_ALU))) == 0,
          $sformatf("DUP_PARTICIPANTS 0x%06h holds an ALU that the map marks faulty", regs.participants));
    reg_read(core_reg(0, `PG_CORE_HOLD_BANK), value);
    check(value > 0, "no bank-conflict hold in the run");
    reg_read(core_reg(0, `PG_CORE_HOLD_MERGE), value);
    check(value > 0, "no merge hold in the run");
    reg_read(core_reg(0, `PG_CORE_HOLD_REMOTE), value);
    check(value > 0, "no remote hold in the run");
    reg_read(repair_reg(0, `PG_REP_REROUTES), value);
    check(value > 0, "no reroute in the run");
    reg_read(repair_reg(0, `PG_REP_FALLBACK), value);
    check(value > 0, "no later issue cycle in the run");
    check(dup_review_event_cycles[0].size() == 0, "duplicate-mismatch event without a fault");
    compare_all();
  endtask

  // Single-step, interrupts, ENABLE written while running, and a host halt meeting a
  // mismatch halt, all with duplication on in core 0.
  int dup_review_step_section;
  int dup_review_loop_section;
  int dup_review_halt_section;
  int dup_review_halt_bundle;
  localparam int DUP_REVIEW_LINE = 3;

  function automatic pg_program dup_review_control_program();
    pg_program prog;
    prog = new(views[0]);
    irq_program_start(prog);
    prog.load_constants('{1, 5, 11, 12, 13, 14}, '{STORE_AREA, 600, 'h3, 'h4, 'h1F, 'h2});
    void'(dup_review_bundle(prog, '{0}, '{enc_movi(10, 1)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_shli(10, 10, 30)}));
    prog.nops(2);

    // stepped bundles
    dup_review_step_section = prog.size();
    void'(dup_review_bundle(prog, '{0}, '{enc_add(20, 11, 12)}));
    void'(dup_review_bundle(prog, '{1}, '{enc_mac(0, 11, 13, 0)}));
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_sub(21, 13, 11), enc_xor_(22, 12, 14)}));
    void'(dup_review_bundle(prog, '{0, NUM_UNITS - 1}, '{enc_shli(23, 12, 4), enc_ldw(24, 1, 0)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_addi(25, 14, 9)}));
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_cmpi(COND_LT, 2, 11, 7), enc_mul(26, 12, 13, 0)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_br(3)}));
    void'(dup_review_bundle(prog, '{1}, '{enc_addi(27, 11, 1)}));
    prog.nops(1);
    void'(dup_review_bundle(prog, '{1}, '{enc_accrd(28, 0, 0, 0, 0)}));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{20, 21, 22, 23, 24, 25, 26, 27, 28});
    prog.finish();

    // loop for interrupts and ENABLE writes
    dup_review_loop_section = prog.size();
    void'(prog.add1(enc_loopr(0, 5, 4)));
    prog.nops(2);
    void'(dup_review_bundle(prog, '{0, 1}, '{enc_addi(20, 20, 1), enc_mac(1, 11, 12, 0)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_xor_(21, 21, 20)}));
    prog.nops(3);
    dup_review_store_results(prog, 1, '{20, 21});
    prog.finish();

    // mismatch halt section
    dup_review_halt_section = prog.size();
    prog.nops(4);
    dup_review_halt_bundle = dup_review_bundle(prog, '{0}, '{enc_or_(15, 10, 11)});
    for (int index = 0; index < 12; index++) void'(dup_review_bundle(prog, '{0}, '{enc_addi(16, 16, 1)}));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{15, 16});
    prog.finish();
    irq_vbase[0] = irq_add_vectors(prog, 32'h1 << DUP_REVIEW_LINE);
    return prog;
  endfunction

  task automatic test_dup_control();
    pg_program prog;
    dup_review_regs_t regs;
    dup_review_expect_t expected;
    bit ok;
    bit [31:0] pairs_before;
    bit [31:0] result;
    int first;
    int early_runs;
    int together_runs;
    int participants_from;
    longint unsigned issued;
    longint unsigned answered;
    longint unsigned start;
    longint unsigned calibrated;
    watchdog_limit = 250_000;
    dup_review_setup();
    irq_reference_clear();
    for (int source = 0; source < IRQ_SOURCES; source++) irq_boot_routes[source] = '0;
    prog = dup_review_control_program();
    prog.print("dup_control");
    dup_review_one_task(prog, 0, 32'hDC00);

    dup_review_prepare();
    irq_set_vbase();
    irq_route_write(DUP_REVIEW_LINE, 0, 1'b1, 2);
    dup_review_set_ctrl(0, 2'b01);
    dbg_open(ok);
    if (!ok) return;
    dbg_bp_write(0, 0, dup_review_step_section, 1'b1);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;

    // single steps, each compared by the halt
    debug_stop(`PG_HALT_BREAKPOINT, 0, 0, "breakpoint before the steps", first, ok);
    if (!ok) return;
    for (int step = 0; step < 11; step++) begin
      string when;
      when = $sformatf("step %0d", step);
      reg_write(repair_reg(0, `PG_REP_DUP_STATUS), 32'h1 << `PG_DUP_CLEAR_PARTICIPANTS);
      reg_read(repair_reg(0, `PG_REP_DUP_PARTICIPANTS), result);
      check(result == 0, $sformatf("%s: DUP_PARTICIPANTS 0x%06h after its clear", when, result));
      reg_read(repair_reg(0, `PG_REP_DUP_PAIRS), pairs_before);
      first = dup_review_issues[0].size();
      participants_from = first;
      debug_step(when, ok);
      if (!ok) return;
      dup_review_read(0, regs);
      check(regs.ctrl[1:0] == 2'b01, $sformatf("%s: DUP_CTRL 0x%0h", when, regs.ctrl));
      dup_review_predict(0, images[0].bundles, first, expected);
      check(expected.bundles == 1, $sformatf("%s: %0d issues seen", when, expected.bundles));
      check(regs.pairs - pairs_before >= expected.pairs_min && regs.pairs - pairs_before <= expected.pairs_max,
            $sformatf("%s (bundle %0d): %0d pairs, the choice rule gives %0d to %0d", when, model.pc[0],
                      regs.pairs - pairs_before, expected.pairs_min, expected.pairs_max));
      check((regs.participants & expected.participants_must) == expected.participants_must &&
            (regs.participants & ~expected.participants_may) == 0,
            $sformatf("%s: DUP_PARTICIPANTS 0x%06h, the choice rule gives 0x%06h to 0x%06h", when, regs.participants,
                      expected.participants_must, expected.participants_may));
      dup_review_check_clean(0, regs, when);
    end
    dbg_bp_write(0, 0, dup_review_step_section, 1'b0);
    debug_resume("resume after the steps");
    dup_review_wait_halted(0, 20000, "end of the stepped section", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "end of the stepped section");

    // ENABLE off and on, two interrupts
    dup_review_start(0, dup_review_loop_section);
    repeat (300) @(posedge clk);
    dup_review_change_ctrl(0, 2'b00);
    repeat (200) @(posedge clk);
    irq_pulse(DUP_REVIEW_LINE);
    repeat (100) @(posedge clk);
    dup_review_change_ctrl(0, 2'b01);
    repeat (200) @(posedge clk);
    irq_pulse(DUP_REVIEW_LINE);
    dup_review_wait_halted(0, 20000, "end of the loop", ok);
    if (!ok) return;
    dup_review_sync(0, 1, "end of the loop");
    check(irq_takes_seen[DUP_REVIEW_LINE] == 2, $sformatf("line %0d taken %0d times, expected twice", DUP_REVIEW_LINE,
                                                          irq_takes_seen[DUP_REVIEW_LINE]));
    foreach (model.irq_errors[index]) fail(model.irq_errors[index]);
    dup_review_read(0, regs);
    dup_review_check_clean(0, regs, "loop");
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%0h after the writes", regs.ctrl));
    dup_review_check_choice(0, images[0].bundles, regs, "loop with ENABLE off and on", participants_from);
    dup_review_expect_checker(0, regs.pairs, "loop with ENABLE off and on");

    // mismatch halt, then with CTRL.HALT around it
    u_plant.stuck_operator(0, 1, `PG_OPERATOR_ALU, DUP_REVIEW_ALU_BIT, 40'h0);
    dup_review_allow_mismatch(0, 1);
    reg_write(repair_reg(0, `PG_REP_DUP_CTRL), 32'h3);
    reg_write(core_reg(0, `PG_CORE_ENTRY), 32'(dup_review_halt_section));
    model.reg_write32(int'(core_reg(0, `PG_CORE_ENTRY)), 32'(dup_review_halt_section));
    early_runs = 0;
    together_runs = 0;
    calibrated = 0;
    for (int run = -1; run <= 16; run++) begin
      string when;
      int events_before;
      int halt_issue;
      int after_bundle;
      bit mismatched;
      when = (run < 0) ? "mismatch halt alone" : $sformatf("host halt at %0d", run - 14);
      dup_review_clear_report(0);
      reg_write(repair_reg(0, `PG_REP_DUP_STATUS), 32'h1 << `PG_DUP_STATUS_HALTED);
      reg_read(repair_reg(0, `PG_REP_DUP_STATUS), result);
      check(result[1:0] == 2'b00, $sformatf("%s: DUP_STATUS 0x%0h before the run", when, result));
      events_before = dup_review_event_cycles[0].size();
      first = dup_review_issues[0].size();
      @(posedge clk);
      dup_review_direct_write(core_reg(0, `PG_CORE_CTRL), 32'h1, issued, start);
      model.debug_start(0);
      model.fw_core_halted[0] = 1'b0;
      if (run >= 0) begin
        dup_review_wait_until(start + calibrated + run - 14);
        dup_review_direct_write(core_reg(0, `PG_CORE_CTRL), 32'h2, issued, answered);
      end
      u_host.direct_idle();
      dbg_wait_halted(0, when, ok);
      if (!ok) return;
      dup_review_follow(0, when);
      model_halted(0);
      model.fw_core_halted[0] = 1'b1;
      dbg_check_halt(0, `PG_HALT_REQUEST, 0, when);
      mismatched = dup_review_event_cycles[0].size() > events_before;
      if (run < 0) begin
        check(mismatched, "no mismatch event in the run with the mismatch halt alone");
        if (!mismatched) return;
        calibrated = dup_review_event_cycles[0][events_before] - start;
        note($sformatf("the mismatch reports %0d cycles after START's answer", calibrated));
      end

      // halt bound
      halt_issue = -1;
      for (int index = first; index < dup_review_issues[0].size(); index++)
        if (dup_review_issues[0][index].pc == dup_review_halt_bundle) halt_issue = index;
      after_bundle = (halt_issue < 0) ? 0 : dup_review_issues[0].size() - 1 - halt_issue;
      reg_read(repair_reg(0, `PG_REP_DUP_STATUS), result);
      if (mismatched) begin
        together_runs += (run >= 0);
        check(halt_issue >= 0 && after_bundle <= 4,
              $sformatf("%s: %0d bundles issued after the mismatching one, the bound is four", when, after_bundle));
        check(result[1:0] == 2'b11, $sformatf("%s: DUP_STATUS 0x%0h, expected MISMATCH and HALTED", when, result));
        check(dup_review_event_cycles[0].size() == events_before + 1, $sformatf("%s: %0d events", when,
                                                                               dup_review_event_cycles[0].size() -
                                                                               events_before));
      end else begin
        early_runs++;
        check(run >= 0 && halt_issue < 0, $sformatf("%s: the mismatching bundle issued without a mismatch", when));
        check(result[1:0] == 2'b00, $sformatf("%s: DUP_STATUS 0x%0h after a halt before the mismatch", when, result));
      end

      // A host halt before the mismatching bundle leaves the mismatch halt to the resumed run.
      // After it the core halted once, so a resume runs to the HALT operation.
      if (!mismatched) begin
        debug_resume({when, ", resume to the mismatch"});
        dbg_wait_halted(0, {when, ", mismatch halt after the resume"}, ok);
        if (!ok) return;
        dup_review_follow(0, {when, ", mismatch halt after the resume"});
        model_halted(0);
        dbg_check_halt(0, `PG_HALT_REQUEST, 0, {when, ", mismatch halt after the resume"});
        reg_read(repair_reg(0, `PG_REP_DUP_STATUS), result);
        check(result[1:0] == 2'b11, $sformatf("%s: DUP_STATUS 0x%0h after the resumed mismatch", when, result));
      end
      debug_resume({when, ", resume"});
      dup_review_wait_halted(0, 5000, {when, ", end"}, ok);
      if (!ok) return;
      dup_review_sync(0, 1, {when, ", end"});
    end
    note($sformatf("host halts: %0d before the mismatch, %0d meeting it", early_runs, together_runs));
    check(together_runs > 0 && early_runs > 0, "the host halts did not reach from before the mismatch to meeting it");
    u_plant.clear();
    dup_review_allow_mismatch(0, 0);
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b11, $sformatf("DUP_CTRL 0x%0h, written 0x3", regs.ctrl));
    dup_review_check_choice(0, images[0].bundles, regs, "end", participants_from);
    dup_review_expect_checker(0, regs.pairs, "end");
    compare_all();
  endtask

  // rst_n in mid-traffic with duplication on and a mismatch recorded, host reads of every DUP
  // register presented in the first cycle after release, then a new boot that must work
  task automatic test_dup_reset();
    pg_program prog;
    dup_review_regs_t regs;
    bit ok;
    int delay;
    bit [31:0] values[9];
    bit [31:0] offsets[9];
    longint unsigned start;
    watchdog_limit = 50000;
    dup_review_setup();

    // loop with external stores and a mismatch
    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{5, 11}, '{2000, 'h3});
    void'(dup_review_bundle(prog, '{0}, '{enc_movi(1, int'(SCRATCH_AREA[15:0]))}));
    void'(dup_review_bundle(prog, '{0}, '{enc_movhi(1, int'(SCRATCH_AREA[31:16]))}));
    void'(dup_review_bundle(prog, '{0}, '{enc_movi(10, 1)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_shli(10, 10, 30)}));
    prog.nops(2);
    void'(prog.add1(enc_loopr(0, 5, 5)));
    prog.nops(2);
    void'(dup_review_bundle(prog, '{0}, '{enc_or_(20, 10, 11)}));
    void'(dup_review_bundle(prog, '{0, NUM_UNITS - 1}, '{enc_addi(21, 21, 1), enc_stw(21, 1, 0)}));
    void'(dup_review_bundle(prog, '{0}, '{enc_add(22, 21, 11)}));
    prog.finish();
    dup_review_one_task(prog, 0, 32'hDF00);
    u_plant.stuck_operator(0, 1, `PG_OPERATOR_ALU, DUP_REVIEW_ALU_BIT, 40'h0);
    dup_review_allow_mismatch(0, 1);
    u_mem.set_backpressure(50);
    u_mem.set_latency(2, 6);

    dup_review_prepare();
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    wait_boot_done(ok);
    if (!ok) return;

    // traffic before the reset
    start = pg_tb_pkg::cycle;
    regs.status = '0;
    while (pg_tb_pkg::cycle - start < 20000 && !(regs.status[0] && u_mem.write_log.size() >= 20)) begin
      reg_read(repair_reg(0, `PG_REP_DUP_STATUS), regs.status);
      repeat (32) @(posedge clk);
    end
    check(regs.status[0] && u_mem.write_log.size() >= 20,
          $sformatf("before the reset: DUP_STATUS 0x%0h, %0d external writes", regs.status, u_mem.write_log.size()));
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01 && regs.status[1:0] == 2'b01 && regs.pairs > 0 && regs.mismatches > 0 &&
          regs.record[`PG_DUP_RECORD_VALID] && (regs.suspect & dup_review_bit(1, 0)) != 0 && regs.participants != 0,
          $sformatf({"before the reset: DUP_CTRL 0x%0h, DUP_STATUS 0x%0h, %0d pairs, %0d mismatches, record %s, ",
                     "suspect 0x%06h, participants 0x%06h"}, regs.ctrl, regs.status, regs.pairs, regs.mismatches,
                    dup_review_record_text(regs.record), regs.suspect, regs.participants));

    // reset in mid-traffic
    delay = u_host.max_delay;
    u_host.max_delay = 0;
    fork
      begin
        bit [1:0] resp;
        u_host.write32(`PG_REG_WATCHDOG_LIMIT, 32'h0000_5555, resp);
      end
    join_none
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);

    // requests of the first cycle after release
    offsets = '{repair_reg(0, `PG_REP_DUP_STATUS), repair_reg(0, `PG_REP_DUP_CTRL), repair_reg(0, `PG_REP_DUP_PAIRS),
                repair_reg(0, `PG_REP_DUP_MISMATCHES), repair_reg(0, `PG_REP_DUP_RECORD),
                repair_reg(0, `PG_REP_DUP_SUSPECT), repair_reg(0, `PG_REP_DUP_PARTICIPANTS), `PG_REG_IRQ_STATUS,
                `PG_REG_IRQ_PENDING};
    fork
      begin
        bit [1:0] resp;
        u_host.write32(`PG_REG_WIN_BASE, 32'h1234_0000, resp);
        check(resp == RESP_OKAY_CODE, $sformatf("host write in the first cycle after reset answered %0d", resp));
      end
      begin
        for (int index = 0; index < 9; index++) begin
          bit [1:0] resp;
          u_host.read32(offsets[index], values[index], resp);
          check(resp == RESP_OKAY_CODE, $sformatf("host read of 0x%04h after reset answered %0d", offsets[index],
                                                  resp));
        end
      end
    join_none
    repeat (6) @(posedge clk);
    u_plant.clear();
    dup_review_allow_mismatch(0, 0);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    clear_observed();
    u_mem.clear_log();
    wait fork;
    u_host.max_delay = delay;
    check(!domain_ready_any[0], "host port ready in the first cycle after reset");
    check(domain_accepted[1], "host requests of the first cycle after reset not accepted in the second");
    for (int index = 0; index < 9; index++)
      check(values[index] == 0, $sformatf("register 0x%04h reads 0x%08h after reset, expected its reset value zero",
                                          offsets[index], values[index]));
    window_base = 32'h1234_0000;

    // new boot, no further reset
    setup_environment();
    u_mem.clear_memory();
    u_mem.set_backpressure(100);
    prog = new(views[0]);
    prog.init_state();
    prog.load_constants('{1, 5, 11, 12}, '{STORE_AREA, 400, 'h3, 'h10});
    void'(prog.add1(enc_loopr(0, 5, 5)));
    prog.nops(2);
    void'(dup_review_bundle(prog, '{0}, '{enc_or_(20, 12, 11)}));
    void'(dup_review_bundle(prog, '{0, NUM_UNITS - 1}, '{enc_addi(21, 21, 1), enc_stw(21, 1, 0)}));
    void'(dup_review_bundle(prog, '{1}, '{enc_add(22, 21, 11)}));
    prog.nops(2);
    dup_review_store_results(prog, 1, '{20, 21, 22});
    prog.finish();
    dup_review_one_task(prog, 0, 32'hDF01);
    install_tasks(TABLE_ADDR);
    configure_repair();
    dup_review_set_ctrl(0, 2'b01);
    debug_boot_start();
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    dup_review_read(0, regs);
    check(regs.ctrl[1:0] == 2'b01, $sformatf("DUP_CTRL 0x%0h after the new boot", regs.ctrl));
    dup_review_check_clean(0, regs, "after reset");
    dup_review_check_choice(0, images[0].bundles, regs, "after reset");
    dup_review_expect_checker(0, regs.pairs, "after reset");
    compare_all();
  endtask
