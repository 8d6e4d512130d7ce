  // Directed router cases. Each case runs on core 0 alone under a host-written fault map, in
  // one or both router modes, and is compared with the fault-free model. Registers are set
  // with MOVI on units whose ALU is healthy, followed by empty bundles, so only the case's own
  // bundles can make the router act, and REROUTES and FALLBACK_CYCLES are known from the rules
  // of the router.

  localparam int FAULT_ANY = -1;

  // registers of the cases: r1 store area, r2 data area, r9 one, r10 to r19 operands, r20 to r27
  // results
  localparam int FAULT_REG_STORE = 1;
  localparam int FAULT_REG_DATA = 2;
  localparam int FAULT_REG_ONE = 9;

  pg_fault_set fault_case_set;
  pg_program   fault_case_prog;
  bit          fault_case_delay_only;
  bit [3:0]    fault_case_req;
  bit          fault_case_req_override;

  // a new environment, program and fault set for the next case; external memory starts empty
  // like the new model's
  function automatic void fault_case_begin(bit delay_only);
    setup_environment();
    u_mem.clear_memory();
    fault_case_set = new(views[0]);
    fault_case_prog = new(views[0]);
    fault_case_delay_only = delay_only;
    fault_case_req_override = 0;
  endfunction

  function automatic int healthy_alu_unit(int nth);
    int count;
    count = 0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (!views[0].ops[unit][OPS_ALU] || fault_case_set.operator_faulty(unit, OPS_ALU)) continue;
      if (count == nth) return unit;
      count++;
    end
    return -1;
  endfunction

  // operand registers with MOVI only: no read-port mux, no forwarding, no faulty ALU
  function automatic void fault_case_setup();
    int healthy;
    int regs[$];
    bit [31:0] values[$];
    int index;
    healthy = 0;
    while (healthy_alu_unit(healthy) >= 0) healthy++;
    regs = '{FAULT_REG_STORE, FAULT_REG_DATA, FAULT_REG_ONE, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19};
    values = '{STORE_AREA, DATA_DST, 1, 32'h0000_1234, 32'hFFFF_8765, 32'h0000_0321, 32'h0000_7F0F, 32'hFFFF_FFFD,
               32'h0000_00C8, 32'h0000_4001, 32'hFFFF_9ABC, 32'h0000_0055, 32'h0000_0777};
    index = -1;
    foreach (regs[entry]) begin
      if (entry % healthy == 0) index = fault_case_prog.new_bundle();
      fault_case_prog.put(index, healthy_alu_unit(entry % healthy), enc_movi(regs[entry], int'(values[entry][15:0])));
    end
    fault_case_prog.nops(4);
  endfunction

  // one bundle from (slot, operation) pairs; the others hold NOP
  function automatic int fault_case_bundle(int slots[$], slot_t ops[$]);
    int index;
    index = fault_case_prog.new_bundle();
    foreach (slots[entry]) fault_case_prog.put(index, slots[entry], ops[entry]);
    return index;
  endfunction

  // fills every free slot of a bundle with an ALU add; the top NUM_UNITS registers are theirs
  function automatic void fault_case_fill(int index);
    for (int unit = 0; unit < NUM_UNITS; unit++)
      if (!fault_case_prog.used[index][unit])
        fault_case_prog.put(index, unit, enc_add(NUM_REGS - NUM_UNITS + unit, 10 + unit % 4, 11 + unit % 5));
  endfunction

  // boots core 0 with the case and compares everything with the model; returns the router
  // counters of core 0
  task automatic fault_case_run(string name, output bit ok, output bit [31:0] reroutes, output bit [31:0] fallback);
    pg_task_image image;
    fault_case_prog.nops(4);
    fault_case_prog.finish();
    images.delete();
    image = new(0);
    fill_data(image, 64, 32'hFA00 + NUM_UNITS);
    image.take(fault_case_prog);
    image.req[3] = 1'b1;
    if (fault_case_req_override) image.req = fault_case_req;
    images.push_back(image);
    u_plant.clear();
    fault_sets_empty(fault_case_delay_only);
    fault_sets[0] = fault_case_set;
    note($sformatf("case %s, %s", name, fault_case_delay_only ? "delay only" : "reroute and split"));
    boot_and_run(BOOT_REGISTERS, ok);
    reroutes = 'x;
    fallback = 'x;
    if (!ok) return;
    compare_all();
    read_router_counters(0, reroutes, fallback);
  endtask

  task automatic fault_case_expect(string name, bit ok, bit [31:0] reroutes, bit [31:0] fallback,
                                   int expected_reroutes, int expected_fallback);
    if (!ok) return;
    if (expected_reroutes != FAULT_ANY)
      check(reroutes == 32'(expected_reroutes), $sformatf("%s, %s: REROUTES %0d, the router rules give %0d", name,
                                                          fault_case_delay_only ? "delay only" : "reroute and split",
                                                          reroutes, expected_reroutes));
    if (expected_fallback != FAULT_ANY)
      check(fallback == 32'(expected_fallback), $sformatf("%s, %s: FALLBACK_CYCLES %0d, the router rules give %0d",
                                                          name, fault_case_delay_only ? "delay only" :
                                                          "reroute and split", fallback, expected_fallback));
  endtask

  // Cycle count of a straight-line program from ENTRY 0 to its HALT, by the rule of the pipeline
  // specification (Cycle count). router_waits[i] and later[i] hold the router's forwarding waits
  // and later issue cycles of bundle i, and apart[i] is set when its two memory operations issue
  // in different cycles. Results of a split bundle are taken from its last issue cycle, which is
  // exact where no bundle reads them within their latency. Memory operations must be
  // unpredicated word accesses to the data TCM through a base register listed in base_value,
  // because the bank hold is only known for those here. first_issue receives the first issue
  // cycle of every bundle up to the HALT, and holds the bank hold cycles.
  typedef struct {
    int cycle;
    int distance;
    bit predicated;
  } rule_producer_t;

  function automatic int rule_cycles(pg_program prog, bit [31:0] base_value[int], int router_waits[int],
                                     int later[int], bit apart[int], ref int first_issue[$], output int holds);
    rule_producer_t producers[64][$];
    int load_cycle[MAX_UNITS];
    int previous;
    int last_busy;
    int halt_cycle;
    first_issue.delete();
    for (int unit = 0; unit < MAX_UNITS; unit++) load_cycle[unit] = -10;
    previous = 2;
    last_busy = -10;
    holds = 0;
    halt_cycle = -1;
    for (int index = 0; index < prog.size() && halt_cycle < 0; index++) begin
      bundle_t bundle;
      int ready;
      int issue;
      int banks[$];
      bit halt;
      bit busy;
      bundle = prog.bundles[index];
      ready = previous + 1;
      halt = 0;
      busy = 0;

      // interlock wait against the issue cycles of older bundles
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        int reads[$];
        int writes[$];
        op = bundle_get(bundle, unit);
        if (f_class(op) == CLASS_NOP) continue;
        if (f_class(op) == CLASS_CTRL) begin
          if (f_op(op) != CTRL_HALT || f_pred(op) != 0 || f_sense(op))
            $fatal(1, "rule_cycles: bundle %0d holds a control operation other than an unpredicated HALT", index);
          halt = 1;
          continue;
        end
        busy = 1;
        op_resources(op, reads, writes);
        foreach (reads[entry]) begin
          if (reads[entry] >= 64) continue;
          for (int older = 0; older < producers[reads[entry]].size(); older++) begin
            rule_producer_t producer;
            producer = producers[reads[entry]][older];
            if (producer.cycle + producer.distance > ready) ready = producer.cycle + producer.distance;
            if (!producer.predicated) break;
          end
        end
        if (prog.view.is_lsu(unit) && writes.size() > 0 && writes[0] < 64 && f_class(op) != CLASS_MEM &&
            load_cycle[unit] + 2 > ready)
          ready = load_cycle[unit] + 2;
        if (f_class(op) == CLASS_MEM) begin
          bit [31:0] address;
          if (f_pred(op) != 0 || f_sense(op) || (f_op(op) != MEM_LDW && f_op(op) != MEM_STW) ||
              !base_value.exists(f_ra(op)))
            $fatal(1, "rule_cycles: bundle %0d unit %0d holds a memory operation the rule is not applied to", index,
                   unit);
          address = base_value[f_ra(op)] + f_imm10(op);
          if (address >= 32'h0001_0000) $fatal(1, "rule_cycles: bundle %0d reaches address 0x%08h", index, address);
          banks.push_back(int'(address[3:2]));
        end
      end
      if (router_waits.exists(index)) ready += router_waits[index];
      first_issue.push_back(ready);
      issue = ready + (later.exists(index) ? later[index] : 0);

      // one hold cycle when both load-store units meet in one bank
      if (banks.size() == 2 && banks[0] == banks[1] && !(apart.exists(index) && apart[index])) holds++;

      // results of the bundle
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        int reads[$];
        int writes[$];
        op = bundle_get(bundle, unit);
        if (f_class(op) == CLASS_NOP || f_class(op) == CLASS_CTRL) continue;
        op_resources(op, reads, writes);
        foreach (writes[entry]) begin
          rule_producer_t producer;
          if (writes[entry] >= 64) continue;
          producer.cycle = issue;
          producer.distance = (f_class(op) == CLASS_MEM) ? 3 :
              (f_class(op) == CLASS_MAC && (f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD)) ? 2 : 1;
          producer.predicated = (f_pred(op) != 0) || f_sense(op);
          producers[writes[entry]].push_front(producer);
        end
        if (f_class(op) == CLASS_MEM && f_op(op) == MEM_LDW) load_cycle[unit] = issue;
      end
      if (busy) last_busy = issue;
      if (halt) halt_cycle = issue;
      previous = issue;
    end
    if (halt_cycle < 0) $fatal(1, "rule_cycles: the program has no HALT");
    return ((halt_cycle + 1 > last_busy + 5) ? halt_cycle + 1 : last_busy + 5) + holds;
  endfunction

  // MAC units of core 0 in ascending order
  function automatic void mac_units(ref int units[$]);
    units.delete();
    for (int unit = 0; unit < NUM_UNITS; unit++) if (views[0].ops[unit][OPS_MAC]) units.push_back(unit);
  endfunction

  // A bundle splits while the MUL and the MAC of the previous bundle are in flight. The delayed
  // MAC reads the MUL result, which reaches it only through the capture at the original read,
  // and an ACCRD of the split bundle reads the accumulator that the older MAC is writing.
  task automatic test_router_split_mac_in_flight();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    int macs[$];
    for (int mode = 0; mode < 2; mode++) begin
      int older;
      int split;
      int later;
      fault_case_begin(mode);
      mac_units(macs);
      if (macs.size() < 3) begin
        fail("router_split_mac_in_flight needs three MAC units on core 0");
        return;
      end
      fault_case_set.add_operator(macs[1], OPS_MAC, 40'hFF_FFFF_FFFF, 40'h00_0000_0000);
      fault_case_setup();
      void'(fault_case_bundle('{macs[0]}, '{enc_accwr(1, 12)}));
      void'(fault_case_bundle('{macs[0]}, '{enc_accwr(0, 13)}));
      fault_case_prog.nops(3);

      // older: MUL r20 on the first MAC unit, MAC into a0 on the third
      older = fault_case_bundle('{macs[0], macs[2]}, '{enc_mul(20, 10, 11, 0), enc_mac(0, 12, 13, 0)});

      // split: MAC a1 += r20 * r14 on the faulty unit, ACCRD of a0 on the first MAC unit, ALU
      // adds on all other units, so no unit is idle
      split = fault_case_bundle('{macs[1], macs[0]}, '{enc_mac(1, 20, 14, 0), enc_accrd(21, 0, 0, 0, 0)});
      fault_case_fill(split);

      // later: read a1 and the add results
      later = fault_case_bundle('{macs[0]}, '{enc_accrd(22, 1, 0, 0, 0)});
      fault_case_prog.nops(2);
      void'(fault_case_bundle('{0}, '{enc_add(23, 20, 21)}));

      // no idle unit, so one later issue cycle in both modes; the MUL wait is an interlock
      fault_case_run("split with MAC in flight", ok, reroutes, fallback);
      fault_case_expect("split with MAC in flight", ok, reroutes, fallback, 0, 1);
    end
  endtask

  // A faulty forwarding path into a consumer in the next bundle: rerouted onto an idle unit,
  // a one-cycle wait when no unit is idle, and a wait for the register file when both paths
  // of the producer are faulty.
  task automatic test_router_forwarding_fault();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    if (NUM_UNITS < 4) begin
      fail("router_forwarding_fault needs four units");
      return;
    end
    for (int mode = 0; mode < 2; mode++) begin
      int index;
      fault_case_begin(mode);
      fault_case_set.add_path(2, `PG_OPERAND_A, 1, `PG_PATH_RESULT, 32'hFFFF_FFFF, 32'h0000_0000);
      fault_case_set.add_path(0, `PG_OPERAND_B, 3, `PG_PATH_RESULT, 32'h0000_0001, 32'h0000_0001);
      fault_case_set.add_path(1, `PG_OPERAND_A, 2, `PG_PATH_RESULT, 32'hFFFF_0000, 32'h0000_0000);
      fault_case_set.add_path(1, `PG_OPERAND_A, 2, `PG_PATH_WRITEBACK, 32'h0000_FFFF, 32'h0000_FFFF);
      fault_case_setup();

      // idle units: u2 needs the faulty result path from u1, u0 is idle and healthy
      void'(fault_case_bundle('{1}, '{enc_add(20, 10, 11)}));
      void'(fault_case_bundle('{2}, '{enc_sub(21, 20, 12)}));
      fault_case_prog.nops(4);

      // no idle unit: u0 needs the faulty result path from u3 on operand B
      void'(fault_case_bundle('{3}, '{enc_xor_(22, 13, 14)}));
      index = fault_case_bundle('{0}, '{enc_sub(23, 15, 22)});
      fault_case_fill(index);
      fault_case_prog.nops(4);

      // both paths from u2 into operand A of u1 are faulty: the value waits for the register file
      void'(fault_case_bundle('{2}, '{enc_or_(24, 16, 17)}));
      index = fault_case_bundle('{1}, '{enc_add(25, 24, 18)});
      fault_case_fill(index);

      // reroute and split: one reroute, then one wait and two waits; delay only: three cases of waits
      fault_case_run("forwarding fault", ok, reroutes, fallback);
      if (mode == 0) fault_case_expect("forwarding fault", ok, reroutes, fallback, 1, 3);
      else fault_case_expect("forwarding fault", ok, reroutes, fallback, 0, 4);
    end
  endtask

  // DR-5 and DR-6: memory operations of a split bundle that meet one word keep bundle order, and
  // two stores to one word are never exchanged. The router rules give each case its cycles, in
  // either mode, because no case can reroute. In the DR-5 cases the delayed operation takes the
  // other load-store unit in the second issue cycle, and the operation it must not pass finds
  // its own unit taken or faulty there and issues in a third (two added cycles, the memory
  // operations in different cycles). In the DR-6 case the bundle waits one cycle for the
  // write-back path and then issues whole, so its two stores meet in one bank (one added cycle
  // and one hold cycle).
  task automatic test_router_split_memory_order();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] cycles;
    int first;
    int second;
    first = NUM_UNITS - 2;
    second = NUM_UNITS - 1;
    for (int scenario = 0; scenario < 4; scenario++) begin
      for (int mode = 0; mode < 2; mode++) begin
        string name;
        int index;
        int clean;
        int case_index;
        int router_waits[int];
        int later[int];
        bit apart[int];
        bit [31:0] bases[int];
        int first_issue[$];
        int holds;
        int expected;
        fault_case_begin(mode);
        case (scenario)
          0: fault_case_set.add_mux(second, `PG_OPERAND_A, 32'hFFFF_FFFF, 32'h0000_0010);
          1: fault_case_set.add_mux(first, `PG_OPERAND_B, 32'hFFFF_FFFF, 32'h0000_0000);
          2: fault_case_set.add_mux(first, `PG_OPERAND_A, 32'h0000_00F0, 32'h0000_0000);
          default:
            fault_case_set.add_path(first, `PG_OPERAND_B, (NUM_UNITS > 2) ? 1 : 0, `PG_PATH_RESULT, 32'hFFFF_FFFF,
                                    32'h5555_5555);
        endcase
        fault_case_setup();

        // a known word at the address, and a distinct value to store, on the load-store unit
        // whose muxes are healthy
        clean = (scenario == 1 || scenario == 2) ? second : first;
        void'(fault_case_bundle('{clean}, '{enc_stw(13, FAULT_REG_STORE, 0)}));
        fault_case_prog.nops(3);
        case (scenario)
          0: begin
            // store on the lower slot, load of the same word on the faulty higher slot
            name = "DR-5 store then delayed load";
            case_index = fault_case_bundle('{first, second}, '{enc_stw(10, FAULT_REG_STORE, 0), enc_ldw(20,
                                                                                                  FAULT_REG_STORE, 0)});
          end
          1: begin
            name = "DR-5 delayed lower store, two stores to one word";
            case_index = fault_case_bundle('{first, second}, '{enc_stw(10, FAULT_REG_STORE, 0), enc_stw(11,
                                                                                                  FAULT_REG_STORE, 0)});
          end
          2: begin
            name = "DR-5 delayed load then store";
            case_index = fault_case_bundle('{first, second}, '{enc_ldw(20, FAULT_REG_STORE, 0), enc_stw(12,
                                                                                                  FAULT_REG_STORE, 0)});
          end
          default: begin
            // DR-6: the lower store's data comes over the faulty result path
            name = "DR-6 two stores to one word, faulty path into the lower store";
            void'(fault_case_bundle('{(NUM_UNITS > 2) ? 1 : 0}, '{enc_add(21, 10, 11)}));
            case_index = fault_case_bundle('{first, second}, '{enc_stw(21, FAULT_REG_STORE, 0), enc_stw(12,
                                                                                                  FAULT_REG_STORE, 0)});
          end
        endcase
        fault_case_prog.nops(4);
        index = fault_case_bundle('{clean}, '{enc_ldw(26, FAULT_REG_STORE, 0)});
        fault_case_prog.nops(4);
        fault_case_run(name, ok, reroutes, fallback);
        if (!ok) continue;

        if (scenario == 3) router_waits[case_index] = 1;
        else later[case_index] = 2;
        apart[case_index] = (scenario != 3);
        bases[FAULT_REG_STORE] = STORE_AREA;
        fault_case_expect(name, ok, reroutes, fallback, 0, (scenario == 3) ? 1 : 2);
        expected = rule_cycles(fault_case_prog, bases, router_waits, later, apart, first_issue, holds);
        reg_read(core_reg(0, `PG_CORE_CYCLES), cycles);
        check(cycles == 32'(expected), $sformatf("%s, %s: CYCLES %0d, the cycle-count rule gives %0d", name,
                                                 mode ? "delay only" : "reroute and split", cycles, expected));
      end
    end
  endtask

  // MFSR of CYCLE in a split bundle: with the ALU of unit 0 faulty and every slot busy, the MFSR
  // of slot 0 has no idle unit to go to and issues in a second cycle on unit 1. Both MFSR of the
  // bundle return the count before its first issue cycle, which the cycle-count rule gives.
  task automatic test_router_split_mfsr();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] cycles;
    for (int mode = 0; mode < 2; mode++) begin
      string name;
      int case_index;
      int router_waits[int];
      int later[int];
      bit apart[int];
      bit [31:0] bases[int];
      int first_issue[$];
      int holds;
      int expected;
      name = "MFSR of CYCLE delayed by a split";
      fault_case_begin(mode);
      fault_case_set.add_operator(0, OPS_ALU);
      fault_case_setup();
      case_index = fault_case_bundle('{0, 1}, '{enc_mfsr(20, SR_CYCLE), enc_mfsr(21, SR_CYCLE)});
      fault_case_fill(case_index);
      fault_case_run(name, ok, reroutes, fallback);
      if (!ok) continue;

      later[case_index] = 1;
      fault_case_expect(name, ok, reroutes, fallback, 0, 1);
      expected = rule_cycles(fault_case_prog, bases, router_waits, later, apart, first_issue, holds);
      reg_read(core_reg(0, `PG_CORE_CYCLES), cycles);
      check(cycles == 32'(expected), $sformatf("%s, %s: CYCLES %0d, the cycle-count rule gives %0d", name,
                                               mode ? "delay only" : "reroute and split", cycles, expected));
      for (int rd = 20; rd <= 21; rd++) begin
        if (observed_regs[0][rd].size() != 1) begin
          fail($sformatf("%s: r%0d written %0d times, once expected", name, rd, observed_regs[0][rd].size()));
          continue;
        end
        check(observed_regs[0][rd][0] == 32'(first_issue[case_index] - 1),
              $sformatf("%s, %s: r%0d = %0d, the count before the first issue cycle is %0d", name,
                        mode ? "delay only" : "reroute and split", rd, observed_regs[0][rd][0],
                        first_issue[case_index] - 1));
      end
    end
  endtask

  // DR-7: one bundle that needs two or more later issue cycles, with a same-bundle write of a
  // register that the last delayed MAC reads
  task automatic test_router_multi_cycle_split();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    int macs[$];
    int variants;
    variants = 2;
    for (int variant = 0; variant < variants; variant++) begin
      for (int mode = 0; mode < 2; mode++) begin
        int in_bundle[$];
        int faulty[$];
        int healthy;
        int delayed;
        int index;
        int slots[$];
        slot_t ops[$];
        string name;
        fault_case_begin(mode);
        mac_units(macs);
        if (macs.size() < 3) begin
          fail("router_multi_cycle_split needs three MAC units on core 0");
          return;
        end

        // MACs of the bundle on the first three (four at eight units) MAC units; the faulty
        // ones are those of DR-7 in variant 0, and every MAC but the first in variant 1
        in_bundle.delete();
        for (int entry = 0; entry < macs.size() && entry < ((NUM_UNITS >= 8) ? 4 : 3); entry++)
          in_bundle.push_back(macs[entry]);
        faulty.delete();
        if (variant == 0) begin
          if (NUM_UNITS >= 8) faulty = '{macs[1], macs[2], macs[3]};
          else faulty = '{macs[1], macs[2]};
          name = (NUM_UNITS >= 8) ? "DR-7 three of four MACs faulty" : "DR-7 MACs of two units faulty";
        end else begin
          for (int entry = 1; entry < macs.size(); entry++) faulty.push_back(macs[entry]);
          name = "DR-7 one healthy MAC unit";
        end
        foreach (faulty[entry]) fault_case_set.add_operator(faulty[entry], OPS_MAC, 40'h00_0000_FFFF, 40'h00_0000_0000);
        healthy = macs.size() - faulty.size();
        fault_case_setup();
        foreach (in_bundle[entry]) void'(fault_case_bundle('{macs[0]}, '{enc_accwr(entry, 10 + entry)}));
        fault_case_prog.nops(3);

        // an older MUL feeds the first MAC; a same-bundle ALU write of r16 must not reach the last
        void'(fault_case_bundle('{macs[0]}, '{enc_mul(20, 12, 13, 0)}));
        slots.delete();
        ops.delete();
        foreach (in_bundle[entry]) begin
          slots.push_back(in_bundle[entry]);
          if (entry == 0) ops.push_back(enc_mac(entry, 20, 14, 0));
          else if (entry == in_bundle.size() - 1) ops.push_back(enc_msu(entry, 16, 15, 1));
          else ops.push_back(enc_mac(entry, 10 + entry, 17, 2));
        end
        index = fault_case_bundle(slots, ops);
        for (int unit = 0; unit < NUM_UNITS; unit++)
          if (!fault_case_prog.used[index][unit]) begin
            fault_case_prog.put(index, unit, enc_addi(16, 18, 5));
            break;
          end
        fault_case_fill(index);
        fault_case_prog.nops(3);
        foreach (in_bundle[entry]) void'(fault_case_bundle('{macs[0]}, '{enc_accrd(24 + entry, entry, 0, 0, 0)}));

        // every MAC of the bundle on a faulty unit is delayed; in each later cycle the healthy
        // MAC units take one delayed MAC each
        delayed = 0;
        foreach (in_bundle[entry]) foreach (faulty[other]) if (in_bundle[entry] == faulty[other]) delayed++;
        fault_case_run(name, ok, reroutes, fallback);
        fault_case_expect(name, ok, reroutes, fallback, 0, (delayed + healthy - 1) / healthy);
      end
    end
  endtask

  // DR-4: a bank-conflict hold after ID while a value is pending on the healthy result path, with
  // the write-back path of the same producer into the consumer faulty
  task automatic test_router_hold_paths();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] hold;
    int producer;
    int consumer;
    if (NUM_UNITS < 4) begin
      fail("router_hold_paths needs two units besides the load-store units");
      return;
    end
    producer = 1;
    consumer = (NUM_UNITS > 4) ? 2 : 0;
    for (int mode = 0; mode < 2; mode++) begin
      fault_case_begin(mode);
      fault_case_set.add_path(consumer, `PG_OPERAND_A, producer, `PG_PATH_WRITEBACK, 32'hFFFF_FFFF, 32'h0F0F_0F0F);
      fault_case_setup();

      // bundle i: the add and two loads of one bank; bundle i+1: the consumer of the add
      void'(fault_case_bundle('{producer, NUM_UNITS - 2, NUM_UNITS - 1}, '{enc_add(20, 10, 11), enc_ldw(
                              21, FAULT_REG_DATA, 0), enc_ldw(22, FAULT_REG_DATA, 16)}));
      void'(fault_case_bundle('{consumer}, '{enc_sub(23, 20, 12)}));
      fault_case_prog.nops(2);
      void'(fault_case_bundle('{consumer}, '{enc_add(24, 20, 23)}));
      fault_case_run("DR-4 hold with a faulty write-back path", ok, reroutes, fallback);
      fault_case_expect("DR-4 hold with a faulty write-back path", ok, reroutes, fallback, 0, 0);
      if (ok) begin
        reg_read(core_reg(0, `PG_CORE_HOLD_BANK), hold);
        check(hold >= 1, $sformatf("DR-4: HOLD_BANK %0d, the two loads share a bank", hold));
      end
    end
  endtask

  // DR-16: unit 0 takes a rerouted operation under BR and LOOP, and never under CALL or LOOPR,
  // which use its ports
  task automatic test_router_unit0_control();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    for (int mode = 0; mode < 2; mode++) begin
      int index;
      fault_case_begin(mode);
      fault_case_set.add_operator(1, OPS_ALU, 32'hFFFF_FFFF, 32'h0000_0000);
      fault_case_setup();

      // each control bundle falls through to the bundle after its delay slots
      index = fault_case_bundle('{0, 1}, '{enc_br(3), enc_add(20, 10, 11)});
      fault_case_fill(index);
      fault_case_prog.nops(4);
      index = fault_case_bundle('{0, 1}, '{enc_loop(0, 1, 3), enc_sub(21, 10, 12)});
      fault_case_fill(index);
      fault_case_prog.nops(4);
      index = fault_case_bundle('{0, 1}, '{enc_call(24, 3), enc_xor_(22, 11, 13)});
      fault_case_fill(index);
      fault_case_prog.nops(4);
      index = fault_case_bundle('{0, 1}, '{enc_loopr(1, FAULT_REG_ONE, 3), enc_and_(23, 14, 15)});
      fault_case_fill(index);
      fault_case_prog.nops(4);

      // reroute and split: two reroutes onto unit 0 and two splits; delay only: four splits
      fault_case_run("DR-16 unit 0 under control operations", ok, reroutes, fallback);
      if (mode == 0) fault_case_expect("DR-16 unit 0 under control operations", ok, reroutes, fallback, 2, 2);
      else fault_case_expect("DR-16 unit 0 under control operations", ok, reroutes, fallback, 0, 4);
    end
  endtask

  // R2-2: a predicated producer whose predicate is false leaves the value on the older
  // producer's write-back path, which is faulty
  task automatic test_router_predicated_producers();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    if (NUM_UNITS < 4) begin
      fail("router_predicated_producers needs four units");
      return;
    end
    for (int mode = 0; mode < 2; mode++) begin
      int index;
      fault_case_begin(mode);
      fault_case_set.add_path(2, `PG_OPERAND_A, 1, `PG_PATH_WRITEBACK, 32'hFFFF_FFFF, 32'h0000_0000);
      fault_case_set.add_path(3, `PG_OPERAND_A, 0, `PG_PATH_WRITEBACK, 32'h8000_0001, 32'h8000_0001);
      fault_case_setup();

      // p1 false, p2 true, decided long before
      void'(fault_case_bundle('{healthy_alu_unit(0), healthy_alu_unit(1)}, '{enc_cmpi(COND_EQ, 1, FAULT_REG_ONE, 0),
                                                                            enc_cmpi(COND_EQ, 2, FAULT_REG_ONE, 1)}));
      fault_case_prog.nops(4);

      // idle units: u2 reads r20 from u3 (predicated, false) or u1 over the faulty write-back path
      void'(fault_case_bundle('{1}, '{enc_add(20, 10, 11)}));
      void'(fault_case_bundle('{3}, '{with_pred(enc_add(20, 12, 13), 1, 0)}));
      void'(fault_case_bundle('{2}, '{enc_sub(21, 20, 14)}));
      fault_case_prog.nops(4);

      // no idle unit: u3 reads r22 from u1 (predicated, true) or u0 over the faulty write-back path
      void'(fault_case_bundle('{0}, '{enc_add(22, 15, 16)}));
      void'(fault_case_bundle('{1}, '{with_pred(enc_or_(22, 17, 18), 2, 0)}));
      index = fault_case_bundle('{3}, '{enc_sub(23, 22, 19)});
      fault_case_fill(index);
      fault_case_prog.nops(4);

      // reroute and split: one reroute and one wait; delay only: two waits
      fault_case_run("R2-2 predicated producers", ok, reroutes, fallback);
      if (mode == 0) fault_case_expect("R2-2 predicated producers", ok, reroutes, fallback, 1, 1);
      else fault_case_expect("R2-2 predicated producers", ok, reroutes, fallback, 0, 2);
    end
  endtask

  // an operation with no capable unit: the task's REQ word leaves out SHIFT, every shifter is
  // marked faulty, and the core halts at the shift with CAUSE 3
  task automatic test_router_unrepairable();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] value;
    int shift_unit;
    int halt_at;
    fault_case_begin(0);
    shift_unit = -1;
    for (int unit = 0; unit < NUM_UNITS; unit++)
      if (views[0].ops[unit][OPS_SHIFT]) begin
        fault_case_set.add_operator(unit, OPS_SHIFT, 32'h0000_00FF, 32'h0000_0000);
        if (shift_unit < 0) shift_unit = unit;
      end
    fault_case_setup();
    void'(fault_case_bundle('{0}, '{enc_add(20, 10, 11)}));
    fault_case_prog.nops(2);
    halt_at = fault_case_bundle('{shift_unit}, '{enc_shli(21, 10, 3)});
    fault_case_fill(halt_at);
    void'(fault_case_bundle('{0}, '{enc_add(22, 10, 11)}));
    fault_case_req_override = 1;
    fault_case_req = 4'b1001;
    fault_case_run("unrepairable shift", ok, reroutes, fallback);
    if (!ok) return;
    check(model.cause[0] == CAUSE_UNREPAIR && model.epc[0] == halt_at,
          $sformatf("test program: model CAUSE %0d EPC %0d, expected the unrepairable shift at %0d", model.cause[0],
                    model.epc[0], halt_at));
    reg_read(core_reg(0, `PG_CORE_STATE), value);
    check(value[3:0] == `PG_ST_EXCEPTION && value[5],
          $sformatf("unrepairable shift: STATE 0x%02h, expected exception and halted", value));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[3], $sformatf("unrepairable shift: IRQ_STATUS 0x%02h without the core-exception event", value));
  endtask

  // memory operations of a random program turned into unpredicated word accesses to the data
  // TCM, loads from the data area and stores to the store area, so that its bank holds follow
  // from the program
  function automatic void rule_local_memory(pg_program prog);
    foreach (prog.bundles[index])
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        int offset;
        op = bundle_get(prog.bundles[index], unit);
        if (f_class(op) != CLASS_MEM) continue;
        offset = int'($signed(f_imm10(op))) & ~3;
        if (f_op(op) >= MEM_STW) op = enc_stw(f_rd(op), pg_random_program::BASE_STORE, offset);
        else op = enc_ldw(f_rd(op), (f_ra(op) == pg_random_program::BASE_STORE) ? pg_random_program::BASE_STORE :
                          pg_random_program::BASE_DATA, offset);
        prog.bundles[index] = bundle_set(prog.bundles[index], unit, op);
      end
  endfunction

  // With an empty map the router adds no cycle: straight-line random programs without control
  // operations take exactly the CYCLES that the cycle-count rule gives for the program, with no
  // map written and with an empty map written in either router mode. INTERLOCK, HOLD_BANK and
  // BUNDLES must match the rule's waits, holds and bundles as well. Every boot clears
  // REPAIR_CFG, so no self-test runs.
  task automatic test_router_empty_map();
    bit ok;
    int expected_cycles[NUM_CORES];
    int expected_waits[NUM_CORES];
    int expected_holds[NUM_CORES];
    int expected_bundles[NUM_CORES];
    for (int pass = 0; pass < 3; pass++) begin
      setup_environment();
      u_mem.clear_memory();
      u_plant.clear();
      one_task_per_core();
      for (int core = 0; core < NUM_CORES; core++) begin
        pg_random_program generator;
        pg_program prog;
        bit [31:0] bases[int];
        int router_waits[int];
        int later[int];
        bit apart[int];
        int first_issue[$];
        generator = new(views[core], 4100 + core, 40);
        generator.control_ops = 0;
        generator.register_pool = NUM_UNITS + 2;
        prog = generator.generate_program(core);
        rule_local_memory(prog);
        bases[pg_random_program::BASE_DATA] = DATA_DST;
        bases[pg_random_program::BASE_STORE] = STORE_AREA;
        expected_cycles[core] = rule_cycles(prog, bases, router_waits, later, apart, first_issue,
                                            expected_holds[core]);
        expected_bundles[core] = first_issue.size();
        expected_waits[core] = 0;
        foreach (first_issue[index]) expected_waits[core] += first_issue[index] - ((index == 0) ? 3 : first_issue[index-1] + 1);
        images[core].take(prog);
        fill_data(images[core], DATA_BYTES / 4, 4200 + core);
        images[core].req[3] = 1'b1;
      end
      faults_configured = 0;
      repair_cfg_cleared = 1;
      if (pass > 0) fault_sets_empty(pass == 2);
      boot_and_run(BOOT_REGISTERS, ok);
      if (!ok) return;
      compare_all();
      for (int core = 0; core < NUM_CORES; core++) begin
        bit [31:0] value;
        string where;
        where = $sformatf("empty map, pass %0d, core %0d", pass, core);
        reg_read(core_reg(core, `PG_CORE_CYCLES), value);
        check(value == 32'(expected_cycles[core]), $sformatf("%s: CYCLES %0d, the cycle-count rule gives %0d", where,
                                                             value, expected_cycles[core]));
        reg_read(core_reg(core, `PG_CORE_BUNDLES), value);
        check(value == 32'(expected_bundles[core]), $sformatf("%s: BUNDLES %0d, the program issues %0d", where, value,
                                                              expected_bundles[core]));
        reg_read(core_reg(core, `PG_CORE_INTERLOCK), value);
        check(value == 32'(expected_waits[core]), $sformatf("%s: INTERLOCK %0d, the interlock rule gives %0d", where,
                                                            value, expected_waits[core]));
        reg_read(core_reg(core, `PG_CORE_HOLD_BANK), value);
        check(value == 32'(expected_holds[core]), $sformatf("%s: HOLD_BANK %0d, the bank rule gives %0d", where, value,
                                                            expected_holds[core]));
      end
    end
  endtask

  // DR-2: two faulty operations in one bundle with one idle unit; the lower slot is rerouted
  // onto the idle unit and the other is delayed to a second issue cycle
  task automatic test_router_two_faults();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    if (NUM_UNITS < 4) begin
      fail("router_two_faults needs four units");
      return;
    end
    for (int mode = 0; mode < 2; mode++) begin
      int index;
      fault_case_begin(mode);
      fault_case_set.add_operator(1, OPS_ALU, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      fault_case_set.add_operator(2, OPS_ALU, 32'h0000_0100, 32'h0000_0000);
      fault_case_setup();

      // u0 is the only idle unit; the add on u3 rewrites r11, which the delayed sub must not see
      index = fault_case_bundle('{1, 2, 3}, '{enc_add(20, 10, 12), enc_sub(21, 11, 13), enc_addi(11, 14, 7)});
      for (int unit = 4; unit < NUM_UNITS; unit++) fault_case_prog.put(index, unit, enc_add(NUM_REGS - NUM_UNITS + unit,
                                                                                          15, 16));
      fault_case_prog.nops(2);
      void'(fault_case_bundle('{0}, '{enc_add(22, 20, 21)}));

      // reroute and split: the add goes to u0 and the sub to a second cycle; delay only: both
      // go to a second cycle, on u0 and u3
      fault_case_run("DR-2 reroute and delay in one bundle", ok, reroutes, fallback);
      if (mode == 0) fault_case_expect("DR-2 reroute and delay in one bundle", ok, reroutes, fallback, 1, 1);
      else fault_case_expect("DR-2 reroute and delay in one bundle", ok, reroutes, fallback, 0, 1);
    end
  endtask

  // every single operator fault that has an idle twin costs no cycle in reroute-and-split mode:
  // the operation moves to the lowest idle unit with a healthy operator of its class
  task automatic test_router_reroute();
    bit ok;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    int cases;
    cases = 0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int operator_index = 0; operator_index < 3; operator_index++) begin
        slot_t op;
        string name;
        if (!views[0].ops[unit][operator_index] || views[0].units_with(CLASS_ALU + operator_index) < 2) continue;
        fault_case_begin(0);
        fault_case_set.add_operator(unit, operator_index, 40'hFF_FFFF_FFFF, 40'hAA_AAAA_AAAA);
        fault_case_setup();
        case (operator_index)
          OPS_ALU: op = enc_sub(20, 10, 11);
          OPS_SHIFT: op = enc_shli(20, 11, 5);
          default: op = enc_mul(20, 10, 11, 1);
        endcase
        void'(fault_case_bundle('{unit}, '{op}));
        fault_case_prog.nops(2);
        void'(fault_case_bundle('{healthy_alu_unit(0)}, '{enc_add(21, 20, 12)}));
        name = $sformatf("single %s fault on unit %0d", (operator_index == OPS_ALU) ? "ALU" :
                         (operator_index == OPS_SHIFT) ? "shifter" : "MAC", unit);
        fault_case_run(name, ok, reroutes, fallback);
        fault_case_expect(name, ok, reroutes, fallback, 1, 0);
        cases++;
      end
    end
    check(cases > 0, "router_reroute found no operator with a twin");
  endtask
