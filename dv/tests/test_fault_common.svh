  // fault sets and router modes, written through the host between reset and boot
  pg_fault_set fault_sets[NUM_CORES];
  bit          router_delay_only[NUM_CORES];
  bit          faults_configured = 0;
  // host-started boots of tests that are not about boot repair run without self-test and rebinding
  bit          repair_cfg_cleared = 1;

  function automatic bit [31:0] repair_reg(int core, int offset);
    return `PG_REG_REPAIR_BASE + `PG_REG_REPAIR_STRIDE * core + offset;
  endfunction

  function automatic void fault_sets_empty(bit delay_only = 0);
    for (int core = 0; core < NUM_CORES; core++) begin
      fault_sets[core] = new(views[core]);
      router_delay_only[core] = delay_only;
    end
    faults_configured = 1;
  endfunction

  task automatic refuse_strap_with_faults();
    if (faults_configured) fail("a fault map needs a boot started by the host");
  endtask

  // runs after reset while every core is halted and no boot runs; self-test and rebinding
  // are switched off, so boot keeps the map and the router does all the repair
  task automatic configure_repair();
    bit [31:0] value;
    if (!faults_configured) begin
      if (repair_cfg_cleared) reg_write(`PG_REG_REPAIR_CFG, 32'h0);
      return;
    end
    reg_write(`PG_REG_REPAIR_CFG, 32'h0);
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_fault_set set;
      set = fault_sets[core];
      reg_write(repair_reg(core, `PG_REP_FMAP_OP), set.fmap_op);
      reg_write(repair_reg(core, `PG_REP_FMAP_MUX), set.fmap_mux);
      for (int consumer = 0; consumer < `PG_MAX_UNITS; consumer++)
        reg_write(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), set.fmap_path[consumer]);
      reg_write(repair_reg(core, `PG_REP_ROUTER), 32'(router_delay_only[core]));

      // read back: the test writes only bits of present units and operators
      reg_read(repair_reg(core, `PG_REP_FMAP_OP), value);
      check(value == set.fmap_op, $sformatf("core %0d FMAP_OP reads 0x%08h, written 0x%08h", core, value,
                                            set.fmap_op));
      reg_read(repair_reg(core, `PG_REP_FMAP_MUX), value);
      check(value == set.fmap_mux, $sformatf("core %0d FMAP_MUX reads 0x%08h, written 0x%08h", core, value,
                                             set.fmap_mux));
      for (int consumer = 0; consumer < `PG_MAX_UNITS; consumer++) begin
        reg_read(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), value);
        check(value == set.fmap_path[consumer], $sformatf("core %0d FMAP_PATH_%0d reads 0x%08h, written 0x%08h",
                                                          core, consumer, value, set.fmap_path[consumer]));
      end
      reg_read(repair_reg(core, `PG_REP_ROUTER), value);
      check(value[0] == router_delay_only[core], $sformatf("core %0d ROUTER reads 0x%08h", core, value));
      reg_read(repair_reg(core, `PG_REP_DEFECT), value);
      check(value[3:0] == 4'h0 && !value[`PG_DEFECT_DIAG_DONE],
            $sformatf("core %0d DEFECT 0x%03h before boot, expected the classes zero while DIAG_DONE is clear", core,
                      value));

      model.set_fault_map(core, set.fmap_op, set.fmap_mux);
`ifdef PG_GATE_LEVEL
      if (!set.empty()) fail("the gate-level build has no fault plant");
`else
      foreach (set.faults[index]) begin
        fault_t f;
        f = set.faults[index];
        case (f.kind)
          FAULT_OPERATOR: u_plant.stuck_operator(core, f.unit, f.index, f.mask, f.value, f.mac_nets);
          FAULT_MUX: u_plant.stuck_mux(core, f.unit, f.index, f.mask[31:0], f.value[31:0]);
          default: u_plant.stuck_path(core, f.unit, f.index, f.producer, f.path, f.mask[31:0], f.value[31:0]);
        endcase
      end
`endif
      if (!set.empty())
        note($sformatf("core %0d: %s, faults %s", core, router_delay_only[core] ? "delay only" : "reroute and split",
                       set.describe()));
    end
  endtask

  // router counters of every core; an empty map adds nothing, delay-only moves nothing, and
  // with no fallback mark set every added cycle is an unmarked one
  task automatic check_router_counters();
    bit [31:0] reroutes;
    bit [31:0] fallback;
    bit [31:0] unmarked;
    for (int core = 0; core < NUM_CORES; core++) begin
      bit empty_map;

      // a test that plants faults without a host-written map checks the diagnosed map itself
`ifndef PG_GATE_LEVEL
      if (!faults_configured && u_plant.active != 0) continue;
`endif
      empty_map = !faults_configured || fault_sets[core].empty();

      // with nothing planted, a boot self-test must leave the map empty
      if (!faults_configured) begin
        bit [31:0] word;
        bit [31:0] marked;
        reg_read(repair_reg(core, `PG_REP_FMAP_OP), marked);
        reg_read(repair_reg(core, `PG_REP_FMAP_MUX), word);
        marked |= word;
        for (int consumer = 0; consumer < `PG_MAX_UNITS; consumer++) begin
          reg_read(repair_reg(core, `PG_REP_FMAP_PATH + 4 * consumer), word);
          marked |= word;
        end
        check(marked == 0, $sformatf("core %0d: fault map not empty after a run with no fault planted", core));
      end
      reg_read(repair_reg(core, `PG_REP_REROUTES), reroutes);
      reg_read(repair_reg(core, `PG_REP_FALLBACK), fallback);
      reg_read(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), unmarked);

      // the healthy classes follow the kept map once DIAG_DONE is set; the boot tests check
      // DIAG_DONE itself
      if (faults_configured) begin
        bit [31:0] defect;
        reg_read(repair_reg(core, `PG_REP_DEFECT), defect);
        if (defect[`PG_DEFECT_DIAG_DONE])
          check(defect[3:0] == fault_sets[core].healthy_classes(),
                $sformatf("core %0d DEFECT 0x%03h after boot, expected classes 0x%0h from the map and the mix", core,
                          defect, fault_sets[core].healthy_classes()));
        else
          check(defect[3:0] == 4'h0, $sformatf("core %0d DEFECT 0x%03h: classes set while DIAG_DONE is clear", core,
                                               defect));
      end
      if (empty_map) begin
        check(reroutes == 0 && fallback == 0 && unmarked == 0,
              $sformatf("core %0d with an empty fault map: REROUTES %0d, FALLBACK_CYCLES %0d, FALLBACK_UNMARKED %0d",
                        core, reroutes, fallback, unmarked));
      end else begin
        if (router_delay_only[core])
          check(reroutes == 0, $sformatf("core %0d in delay-only mode: REROUTES %0d", core, reroutes));
        check(unmarked == fallback, $sformatf("core %0d: FALLBACK_UNMARKED %0d, FALLBACK_CYCLES %0d, no bundle marked",
                                              core, unmarked, fallback));
        note($sformatf("core %0d: REROUTES %0d, FALLBACK_CYCLES %0d", core, reroutes, fallback));
      end
    end
  endtask

  task automatic read_router_counters(int core, output bit [31:0] reroutes, output bit [31:0] fallback);
    reg_read(repair_reg(core, `PG_REP_REROUTES), reroutes);
    reg_read(repair_reg(core, `PG_REP_FALLBACK), fallback);
  endtask
