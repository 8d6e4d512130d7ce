  // MFSR of CYCLE in a bundle that the router splits. Unit 1's ALU is faulty, planted and
  // marked, so the MFSR in slot 1 is rerouted or delayed while the one in slot 0 issues at
  // once. Both must return the count of the bundle's first issue cycle, and an MFSR in the next
  // bundle returns that count plus the issue cycles of the bundle. The model has no cycle
  // counter, so the expected counts come from the undelayed MFSR and these rules.

  task automatic mfsr_case(bit delay_only, bit full, string name);
    pg_task_image image;
    int index;
    bit ok;
    bit split;
    bit [31:0] reroutes;
    bit [31:0] fallback;
    logic [38:0] word;
    bit [31:0] delayed;
    bit [31:0] undelayed;
    bit [31:0] next;
    if (NUM_UNITS < 2) return;
    split = delay_only || full;
    fault_case_begin(delay_only);
    fault_case_set.add_operator(1, OPS_ALU, 32'hFFFF_FFFF, 32'h0000_5A5A);
    fault_case_setup();
    index = fault_case_bundle('{0, 1}, '{enc_mfsr(21, SR_CYCLE), enc_mfsr(20, SR_CYCLE)});
    if (full) fault_case_fill(index);
    void'(fault_case_bundle('{0}, '{enc_mfsr(22, SR_CYCLE)}));
    fault_case_prog.nops(2);
    void'(fault_case_bundle('{NUM_UNITS - 2, NUM_UNITS - 1}, '{enc_stw(20, FAULT_REG_STORE, 0),
                                                               enc_stw(21, FAULT_REG_STORE, 4)}));
    void'(fault_case_bundle('{NUM_UNITS - 2}, '{enc_stw(22, FAULT_REG_STORE, 8)}));
    fault_case_prog.nops(2);
    fault_case_prog.finish();

    images.delete();
    image = new(0);
    image.take(fault_case_prog);
    image.req[3] = 1'b1;
    images.push_back(image);
    u_plant.clear();
    fault_sets_empty(delay_only);
    fault_sets[0] = fault_case_set;
    note($sformatf("case %s, %s", name, delay_only ? "delay only" : "reroute and split"));
    boot_cluster(BOOT_REGISTERS);
    wait_boot_done(ok);
    if (!ok) return;
    wait_tasks_ended(8'h01, ok);
    if (!ok) return;

    backdoor_read(0, STORE_AREA, word);
    delayed = word[31:0];
    backdoor_read(0, STORE_AREA + 4, word);
    undelayed = word[31:0];
    backdoor_read(0, STORE_AREA + 8, word);
    next = word[31:0];
    note($sformatf("%s: MFSR CYCLE slot 0 %0d, slot 1 %0d, next bundle %0d", name, undelayed, delayed, next));
    check(delayed == undelayed,
          $sformatf("%s, %s: the %s MFSR of CYCLE returned %0d, the one in the same bundle %0d", name,
                    delay_only ? "delay only" : "reroute and split", split ? "delayed" : "rerouted", delayed,
                    undelayed));
    check(next == undelayed + (split ? 32'd2 : 32'd1),
          $sformatf("%s, %s: MFSR of CYCLE in the next bundle returned %0d, the split bundle's first issue was %0d",
                    name, delay_only ? "delay only" : "reroute and split", next, undelayed));
    read_router_counters(0, reroutes, fallback);
    check(reroutes == (split ? 0 : 1) && fallback == (split ? 1 : 0),
          $sformatf("%s: REROUTES %0d FALLBACK_CYCLES %0d, the router rules give %0d and %0d", name, reroutes, fallback,
                    split ? 0 : 1, split ? 1 : 0));
  endtask

  task automatic test_mfsr_cycle_split();
    mfsr_case(1'b0, 1'b1, "full bundle, MFSR delayed");
    mfsr_case(1'b1, 1'b1, "full bundle, MFSR delayed");
    if (NUM_UNITS > 2) begin
      mfsr_case(1'b1, 1'b0, "idle units, MFSR delayed");
      mfsr_case(1'b0, 1'b0, "idle units, MFSR rerouted");
    end
  endtask
