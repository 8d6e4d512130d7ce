`include "pg_defs.vh"

module selftest_unit_tb #(
    parameter int NumUnits = 6,
    // zero selects the default mix: an ALU and a multiply-accumulate everywhere, shifters on unit 0
    // and on units 2 and 3 where they are not load-store units (the last unit too below five units)
    parameter logic [23:0] Mix = '0
);

  localparam int CoreId = 1;
  localparam int CycleLimit = 40000;
  localparam logic [31:0] RepairBlock = 32'h3000_1000 + 32'h100 * CoreId;
  localparam logic [31:0] RecordBase = 32'h1000_0000 + 32'h10_0000 * CoreId + 32'hFF00;
  localparam logic [31:0] BundleZero = 32'h2000_0000 + 32'h10_0000 * CoreId;
  localparam logic [31:0] Marker = 32'h5044_5200 + CoreId;

  function automatic logic [NumUnits*3-1:0] unit_mix();
    logic [NumUnits*3-1:0] ops;
    if (Mix != 0) return Mix[NumUnits*3-1:0];
    for (int u = 0; u < NumUnits; u++) begin
      ops[3*u]   = 1'b1;
      ops[3*u+1] = (u == 0) || (((u == 2) || (u == 3)) && (u < NumUnits - 2)) ||
          ((u == NumUnits - 1) && (NumUnits < 5));
      ops[3*u+2] = 1'b1;
    end
    return ops;
  endfunction

  localparam logic [NumUnits*3-1:0] UnitOps = unit_mix();

  // units that carry each fault
  function automatic int first_with(int operator);
    for (int u = 0; u < NumUnits; u++) if (UnitOps[3*u+operator]) return u;
    return -1;
  endfunction

  function automatic int last_with(int operator);
    for (int u = NumUnits - 1; u >= 0; u--) if (UnitOps[3*u+operator]) return u;
    return -1;
  endfunction

  // the first unit with an ALU and no shifter, whose forwarding sessions are skipped when its ALU
  // fails, else the last unit
  function automatic int alu_only_unit();
    for (int u = 0; u < NumUnits; u++) if (UnitOps[3*u] && !UnitOps[3*u+1]) return u;
    return NumUnits - 1;
  endfunction

  localparam int AluUnit = first_with(0);
  localparam int AluOnlyUnit = alu_only_unit();
  localparam int ShiftUnit = last_with(1);
  localparam int ProductUnit = first_with(2);
  localparam int AccumulateUnit = last_with(2);
  localparam int LastUnit = NumUnits - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic selftest_start = 1'b0;
  logic guard_start = 1'b0;
  logic selftest_busy;
  logic selftest_done;
  logic diag_done;
  logic [31:0] selftest_cycles;
  logic guard_done;
  logic guard_port_pass;
  logic core_halted;

  // self-test bus port
  logic req_valid;
  logic req_ready;
  logic [31:0] req_addr;
  logic req_write;
  logic [3:0] req_len;
  logic req_last;
  logic [127:0] req_wdata;
  logic [15:0] req_wstrb;
  logic rsp_valid = 1'b0;
  logic rsp_ready;
  logic [127:0] rsp_rdata = '0;
  logic [1:0] rsp_err = 2'b00;

  pg_core #(
      .CORE_ID  (CoreId),
      .NUM_UNITS(NumUnits),
      .NUM_REGS (64),
      .UNIT_OPS (UnitOps)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .core_start            (1'b0),
      .core_entry            ('0),
      .core_vbase            ('0),
      .core_halt_req         (1'b0),
      .core_task_id          ('0),
      .core_running          (),
      .core_halted           (core_halted),
      .core_exception        (),
      .core_epc              (),
      .core_cause            (),
      .perf_cycles           (),
      .perf_bundles          (),
      .perf_interlock        (),
      .perf_hold_bank        (),
      .perf_hold_merge       (),
      .perf_hold_remote      (),
      .perf_hold_ext         (),
      .ecc_count             (),
      .ecc_addr              (),
      .ecc_uncorrectable     (),
      .bus_error             (),
      .dtcm_ready            (),
      .fmap_op               ('0),
      .fmap_mux              ('0),
      .fmap_path             ('0),
      .router_delay_only     (1'b0),
      .perf_reroutes         (),
      .perf_fallback         (),
      .perf_fallback_unmarked(),
      .selftest_start        (selftest_start),
      .selftest_busy         (selftest_busy),
      .selftest_done         (selftest_done),
      .diag_done             (diag_done),
      .selftest_cycles       (selftest_cycles),
      .guard_start           (guard_start),
      .guard_done            (guard_done),
      .guard_port_pass       (guard_port_pass),
      .m_test_req_valid      (req_valid),
      .m_test_req_ready      (req_ready),
      .m_test_req_addr       (req_addr),
      .m_test_req_write      (req_write),
      .m_test_req_len        (req_len),
      .m_test_req_last       (req_last),
      .m_test_req_wdata      (req_wdata),
      .m_test_req_wstrb      (req_wstrb),
      .m_test_rsp_valid      (rsp_valid),
      .m_test_rsp_ready      (rsp_ready),
      .m_test_rsp_rdata      (rsp_rdata),
      .m_test_rsp_err        (rsp_err),
      .m_test_rsp_last       (1'b1),
      .m_rmt_req_valid       (),
      .m_rmt_req_ready       (1'b1),
      .m_rmt_req_addr        (),
      .m_rmt_req_write       (),
      .m_rmt_req_len         (),
      .m_rmt_req_last        (),
      .m_rmt_req_wdata       (),
      .m_rmt_req_wstrb       (),
      .m_rmt_rsp_valid       (1'b0),
      .m_rmt_rsp_ready       (),
      .m_rmt_rsp_rdata       ('0),
      .m_rmt_rsp_err         (2'b00),
      .m_rmt_rsp_last        (1'b1),
      .s_dtcm_req_valid      (1'b0),
      .s_dtcm_req_ready      (),
      .s_dtcm_req_addr       ('0),
      .s_dtcm_req_write      (1'b0),
      .s_dtcm_req_len        ('0),
      .s_dtcm_req_last       (1'b1),
      .s_dtcm_req_wdata      ('0),
      .s_dtcm_req_wstrb      ('0),
      .s_dtcm_rsp_valid      (),
      .s_dtcm_rsp_ready      (1'b1),
      .s_dtcm_rsp_rdata      (),
      .s_dtcm_rsp_err        (),
      .s_dtcm_rsp_last       (),
      .s_ptcm_req_valid      (1'b0),
      .s_ptcm_req_ready      (),
      .s_ptcm_req_addr       ('0),
      .s_ptcm_req_write      (1'b0),
      .s_ptcm_req_len        ('0),
      .s_ptcm_req_last       (1'b1),
      .s_ptcm_req_wdata      ('0),
      .s_ptcm_req_wstrb      ('0),
      .s_ptcm_rsp_valid      (),
      .s_ptcm_rsp_ready      (1'b1),
      .s_ptcm_rsp_rdata      (),
      .s_ptcm_rsp_err        (),
      .s_ptcm_rsp_last       ()
  );

  int checks;
  int failures;

  task automatic expect_equal(logic [63:0] actual, logic [63:0] expected, string what);
    checks++;
    if (actual !== expected) begin
      failures++;
      $error("%s: got %0h, expected %0h", what, actual, expected);
    end
  endtask

  // bus target: a word memory, random backpressure and one error address
  logic [31:0] memory[logic [31:0]];
  logic [31:0] write_order[$];
  logic [31:0] error_address = 32'hFFFF_FFFF;
  logic pending = 1'b0;
  logic [31:0] pending_addr;
  logic pending_write;

  always_ff @(posedge clk) begin
    req_ready <= ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (rsp_valid && rsp_ready) rsp_valid <= 1'b0;
    if (req_valid && req_ready) begin
      if (pending || rsp_valid) begin
        failures++;
        $error("request while a response is owed");
      end
      if (req_len != 0 || !req_last) begin
        failures++;
        $error("self-test request is not a single beat");
      end
      if (req_write) begin
        if (req_wstrb != (16'h000F << req_addr[3:0])) begin
          failures++;
          $error("strobes %04h for address %08h", req_wstrb, req_addr);
        end
        if (req_addr != error_address) begin
          memory[req_addr] = req_wdata[req_addr[3:2]*32+:32];
          write_order.push_back(req_addr);
        end
      end
      pending <= 1'b1;
      pending_addr <= req_addr;
      pending_write <= req_write;
    end
    if (pending && !rsp_valid && $urandom_range(0, 1) == 0) begin
      pending   <= 1'b0;
      rsp_valid <= 1'b1;
      rsp_err   <= (pending_addr == error_address) ? 2'b10 : 2'b00;
      rsp_rdata <= '0;
      if (!pending_write && memory.exists(pending_addr))
        rsp_rdata[pending_addr[3:2]*32+:32] <= memory[pending_addr];
    end
  end

  // expected fault map, in register layout, from the diagnosis table and the effects of each
  // fault in the fault model
  logic [31:0] expect_op;
  logic [31:0] expect_mux;
  logic [31:0] expect_path[8];

  function automatic void expect_clear();
    expect_op  = '0;
    expect_mux = '0;
    for (int c = 0; c < 8; c++) expect_path[c] = '0;
  endfunction

  function automatic void expect_operators_of(int unit);
    for (int c = 0; c < 3; c++) if (UnitOps[3*unit+c]) expect_op[3*unit+c] = 1'b1;
  endfunction

  // a forwarding session runs when its producer has an ALU or a shifter whose own session passed;
  // a unit with neither produces nothing in the forwarding sessions
  function automatic bit can_produce(int unit);
    return (UnitOps[3*unit] && !expect_op[3*unit]) || (UnitOps[3*unit+1] && !expect_op[3*unit+1]);
  endfunction

  function automatic void expect_paths_into(int consumer, int operand);
    for (int p = 0; p < NumUnits; p++)
    if (can_produce(p)) for (int q = 0; q < 2; q++) expect_path[consumer][16*operand+2*p+q] = 1'b1;
  endfunction

  // DEFECT class bits from the expected map and the mix
  function automatic logic [31:0] expected_defect();
    logic [3:0] healthy;
    healthy = '0;
    for (int u = 0; u < NumUnits; u++) begin
      if (!expect_mux[2*u] && !expect_mux[2*u+1]) begin
        for (int c = 0; c < 3; c++) if (UnitOps[3*u+c] && !expect_op[3*u+c]) healthy[c] = 1'b1;
        if (u >= NumUnits - 2) healthy[3] = 1'b1;
      end
    end
    return {23'd0, 1'b1, 4'd0, healthy};
  endfunction

  // MAC session issues: every MAC unit takes each pattern in the same cycle, so the session
  // lasts its pattern count whatever the number of MAC units
  localparam int MacPatterns = 256 + 512 + 2048 + 8;
  bit count_mac = 0;
  int mac_cycles;
  int mac_partial_cycles;

  always @(posedge clk)
    if (count_mac) begin
      logic [NumUnits-1:0] issuing;
      logic [NumUnits-1:0] capable;
      for (int u = 0; u < NumUnits; u++) begin
        issuing[u] = dut.u_selftest.issue_valid[u] &&
            dut.u_selftest.issue_slot[`PG_SLOT_W*u+29+:3] == `PG_CLASS_MAC;
        capable[u] = UnitOps[3*u+2];
      end
      if (issuing != '0) begin
        mac_cycles++;
        if (issuing != capable) mac_partial_cycles++;
      end
    end

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic run_selftest(string name);
    int cycles;
    memory.delete();
    write_order.delete();
    expect_equal(core_halted, 1'b1, {name, ": core halted before the start"});
    pulse(selftest_start);
    cycles = 0;
    while (!selftest_done && cycles < CycleLimit) begin
      @(posedge clk);
      cycles++;
    end
    expect_equal(selftest_done, 1'b1, {name, ": self-test finished"});
    @(negedge clk);
    expect_equal(diag_done, 1'b1, {name, ": diag_done"});
    expect_equal(selftest_busy, 1'b0, {name, ": idle after done"});
    expect_equal(memory[RepairBlock+'h00], expect_op, {name, ": FMAP_OP register"});
    expect_equal(memory[RepairBlock+'h04], expect_mux, {name, ": FMAP_MUX register"});
    for (int c = 0; c < NumUnits; c++)
      expect_equal(memory[RepairBlock+'h08+4*c], expect_path[c], $sformatf(
                   "%s: FMAP_PATH_%0d register", name, c));
    expect_equal(memory[RecordBase+'h04], expected_defect(), {name, ": record DEFECT"});
    expect_equal(memory[RecordBase+'h08], expect_op, {name, ": record FMAP_OP"});
    expect_equal(memory[RecordBase+'h0C], expect_mux, {name, ": record FMAP_MUX"});
    for (int c = 0; c < 8; c++)
      expect_equal(memory[RecordBase+'h10+4*c], expect_path[c], $sformatf(
                   "%s: record FMAP_PATH_%0d", name, c));
    expect_equal(memory[RecordBase+'h30], selftest_cycles, {name, ": record SELFTEST_CYCLES"});
    expect_equal(memory[RecordBase], Marker, {name, ": record MARKER"});
    expect_equal(write_order[$], RecordBase, {name, ": MARKER written last"});
    expect_equal(write_order.size(), 2 + NumUnits + 13, {name, ": number of writes"});
    $display("%s: %0d cycles", name, selftest_cycles);
  endtask

  task automatic run_guard(string name, bit pass);
    int cycles;
    write_order.delete();
    pulse(guard_start);
    cycles = 0;
    while (!guard_done && cycles < 1000) begin
      @(posedge clk);
      cycles++;
    end
    expect_equal(guard_done, 1'b1, {name, ": guard finished"});
    @(negedge clk);
    expect_equal(guard_port_pass, pass, {name, ": guard_port_pass"});
    expect_equal(write_order.size() > 0 && write_order[0] == RecordBase, 1'b1, {
                 name, ": MARKER written first"});
    if (pass) begin
      expect_equal(write_order.size(), 3, {name, ": marker and two KEY writes"});
      expect_equal(write_order[1], RepairBlock + 'h60, {name, ": first KEY address"});
      expect_equal(write_order[2], RepairBlock + 'h60, {name, ": second KEY address"});
      expect_equal(memory[RepairBlock+'h60], 32'h4B45_5932, {name, ": second KEY word"});
    end else begin
      expect_equal(write_order.size(), 1, {name, ": no KEY write after a failed check"});
    end
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    expect_clear();
    mac_cycles = 0;
    mac_partial_cycles = 0;
    count_mac = 1;
    run_selftest("fault-free");
    count_mac = 0;
    expect_equal(mac_cycles, MacPatterns, "fault-free: cycles with a MAC-class issue");
    expect_equal(mac_partial_cycles, 0, "fault-free: MAC-class issue cycles without every MAC unit");
    $display("fault-free: MAC session %0d cycles, %0d of them without every MAC unit", mac_cycles, mac_partial_cycles);

    // operator outputs: only the operator's own bit, as the forwarding sessions pass their values
    // through an operator whose session passed (the shifter of a unit whose ALU failed), or are
    // skipped
    expect_clear();
    force dut.u_exec.g_unit[AluUnit].u_unit.alu_result[5] = 1'b0;
    expect_op[3*AluUnit+0] = 1'b1;
    run_selftest($sformatf("alu unit %0d bit 5 stuck at 0", AluUnit));
    release dut.u_exec.g_unit[AluUnit].u_unit.alu_result[5];

    expect_clear();
    force dut.u_exec.g_unit[AluOnlyUnit].u_unit.alu_result[31] = 1'b1;
    expect_op[3*AluOnlyUnit+0] = 1'b1;
    run_selftest($sformatf("alu unit %0d bit 31 stuck at 1", AluOnlyUnit));
    release dut.u_exec.g_unit[AluOnlyUnit].u_unit.alu_result[31];

    expect_clear();
    force dut.u_exec.g_unit[ShiftUnit].u_unit.shift_result[0] = 1'b1;
    expect_op[3*ShiftUnit+1] = 1'b1;
    run_selftest($sformatf("shifter unit %0d bit 0 stuck at 1", ShiftUnit));
    release dut.u_exec.g_unit[ShiftUnit].u_unit.shift_result[0];

    expect_clear();
    force dut.u_exec.g_unit[ProductUnit].u_unit.mac_product[7] = 1'b1;
    expect_op[3*ProductUnit+2] = 1'b1;
    run_selftest($sformatf("mac product unit %0d bit 7 stuck at 1", ProductUnit));
    release dut.u_exec.g_unit[ProductUnit].u_unit.mac_product[7];

    expect_clear();
    force dut.u_exec.g_unit[AccumulateUnit].u_unit.mac_accumulate[39] = 1'b0;
    expect_op[3*AccumulateUnit+2] = 1'b1;
    run_selftest($sformatf("mac accumulate unit %0d bit 39 stuck at 0", AccumulateUnit));
    release dut.u_exec.g_unit[AccumulateUnit].u_unit.mac_accumulate[39];

    // read-port mux: its operators and every path into it that runs fail too; the sessions from
    // its own unit are skipped, as all its operators failed
    expect_clear();
    force dut.u_exec.g_unit[1].operand_b_mux[3] = 1'b1;
    expect_mux[2*1+1] = 1'b1;
    expect_operators_of(1);
    expect_paths_into(1, 1);
    run_selftest("operand B mux unit 1 bit 3 stuck at 1");
    release dut.u_exec.g_unit[1].operand_b_mux[3];

    // forwarding paths
    expect_clear();
    force dut.u_exec.g_unit[LastUnit].g_operand[0].g_producer[0].result_path[0] = 1'b1;
    if (can_produce(0)) expect_path[LastUnit][2*0+0] = 1'b1;
    run_selftest($sformatf("result path 0 to unit %0d operand A bit 0 stuck at 1", LastUnit));
    release dut.u_exec.g_unit[LastUnit].g_operand[0].g_producer[0].result_path[0];

    expect_clear();
    force dut.u_exec.g_unit[0].g_operand[1].g_producer[LastUnit].writeback_path[31] = 1'b0;
    if (can_produce(LastUnit)) expect_path[0][16+2*LastUnit+1] = 1'b1;
    run_selftest($sformatf("write-back path %0d to unit 0 operand B bit 31 stuck at 0", LastUnit));
    release dut.u_exec.g_unit[0].g_operand[1].g_producer[LastUnit].writeback_path[31];

    // stalled pattern application keeps diagnosis from completing
    expect_clear();
    force dut.u_selftest.pattern_enable = 1'b0;
    pulse(selftest_start);
    repeat (20000) @(posedge clk);
    expect_equal(selftest_busy, 1'b1, "stalled: still busy");
    expect_equal(diag_done, 1'b0, "stalled: diag_done clear");
    release dut.u_selftest.pattern_enable;
    while (!selftest_done) @(posedge clk);
    @(negedge clk);
    expect_equal(diag_done, 1'b1, "stalled then released: diag_done");

    // guard
    run_guard("guard", 1'b1);
    error_address = BundleZero;
    run_guard("guard with a failing program TCM read", 1'b0);
    error_address = RecordBase + 'h30;
    memory.delete();
    pulse(selftest_start);
    while (!selftest_done) @(posedge clk);
    @(negedge clk);
    expect_equal(diag_done, 1'b0, "record write refused: diag_done clear");
    expect_equal(memory.exists(RecordBase), 1'b0, "record write refused: no MARKER");

    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "self-test unit test failed");
    $finish;
  end

endmodule
