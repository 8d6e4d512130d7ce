  // Host rights go with the requests of the run that the host started, not with the whole repair
  // port. The first master's engine is stalled in its foreign repair of the last core and loses
  // the role, and boot ends around it. Once every task has ended and the last core is halted,
  // the host starts a descriptor chain on core 0's transfer controller and the stalled engine is
  // let go, so that its writes into the last core's program TCM share core 0's repair port with
  // the chain. The rights table gives that engine no right there (its master privilege ended),
  // while the host's rights would take the write, so it must be refused and logged as
  // initiator 8, and the chain must still finish and deliver its data.
  localparam int RIGHTS_DESCRIPTORS = 8;
  localparam int RIGHTS_MOVE_BYTES = 512;
  localparam bit [31:0] RIGHTS_DESC_AREA = SCRATCH_AREA + 32'h1_0000;
  localparam bit [31:0] RIGHTS_SOURCE_AREA = SCRATCH_AREA + 32'h1_1000;
  localparam int RIGHTS_DEST_OFFSET = 'h8000;

  task automatic test_firewall_host_chain();
    bit ok;
    int last;
    bit [31:0] value;
    bit [31:0] info;
    bit [31:0] logged;
    bit [31:0] status;
    bit refused_while_busy;
    longint unsigned start;
    logic [31:0] bundles_before[$];
    logic [31:0] bundles_after[$];
    if (NUM_CORES < 3) begin
      fail("the case needs a declined core and two candidates");
      return;
    end
    last = NUM_CORES - 1;

    // the boot of boot_master_stall, with core 0's engine left stalled after it
    repair_setup();
    repair_tasks(NUM_CORES, 8'h00);
    one_fault_each();
    engine_force(last, 0);
    model.repair_kat_fail[last] = 1'b1;
    model.repair_master_stalls[0] = 1'b1;
    repair_boot(CFG_SELFTEST | CFG_REBIND, 32'h0, 32'd3000);
    check(model.plan_elections == 2 && model.plan_foreign[last],
          $sformatf("model: %s, expected a second election and foreign repair", model.plan_summary()));
    start = pg_tb_pkg::cycle;
    value = '0;
    while (value[6:4] < 3'd3 && pg_tb_pkg::cycle - start < 400000) begin
      reg_read(`PG_REG_COORD, value);
      repeat (8) @(posedge clk);
    end
    check(value[6:4] == 3'd3 && value[3] && value[2:0] == 3'd0,
          $sformatf("COORD 0x%04h: expected core 0 elected in the global phase", value));
    engine_force(0, 1);
    repair_wait_done(ok);
    if (!ok) begin
      engine_release_all();
      return;
    end
    repair_check_release();
    repair_compare();

    // the last core has ended its task, so no boot runs and it is halted
    reg_read(core_reg(last, `PG_CORE_STATE), value);
    check(value[5], $sformatf("CORE_%0d STATE 0x%02h, expected halted", last, value));
    reg_read(`PG_REG_FW_INFO, info);
    if (info[31]) reg_write(`PG_REG_FW_INFO, 32'h8000_0000);
    reg_write(`PG_REG_IRQ_STATUS, 32'h60);
    abort_read_bundles(last, 0, 8, bundles_before);

    // a chain of moves from external memory into core 0's data TCM, slowed by latency and
    // backpressure, and started by the host
    u_mem.set_backpressure(50);
    u_mem.set_latency(20, 60);
    for (int index = 0; index < RIGHTS_DESCRIPTORS; index++) begin
      bit [31:0] descriptor;
      descriptor = RIGHTS_DESC_AREA + 32'(16 * index);
      ext_write32(descriptor, RIGHTS_SOURCE_AREA + 32'(RIGHTS_MOVE_BYTES * index));
      ext_write32(descriptor + 4, `PG_ADDR_DTCM_BASE + 32'(RIGHTS_DEST_OFFSET + RIGHTS_MOVE_BYTES * index));
      ext_write32(descriptor + 8, 32'(RIGHTS_MOVE_BYTES));
      ext_write32(descriptor + 12, index == RIGHTS_DESCRIPTORS - 1 ? 32'h0 : descriptor + 16);
    end
    for (int word = 0; word < RIGHTS_DESCRIPTORS * RIGHTS_MOVE_BYTES / 4; word++)
      ext_write32(RIGHTS_SOURCE_AREA + 32'(4 * word), 32'h7700_0000 + 32'(word));
    reg_write(xfer_reg(0, `PG_XFER_DESC), RIGHTS_DESC_AREA);
    reg_write(xfer_reg(0, `PG_XFER_CTRL), 32'h1);
    reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
    check(status[`PG_XFER_STATUS_BUSY], $sformatf("XFER_0 STATUS 0x%02h right after the start", status));
    engine_release_all();

    // the refusal comes while the chain is still busy
    refused_while_busy = 1'b0;
    info = '0;
    start = pg_tb_pkg::cycle;
    while (!info[31] && pg_tb_pkg::cycle - start < 200000) begin
      reg_read(`PG_REG_FW_INFO, info);
      if (info[31]) begin
        reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
        refused_while_busy = status[`PG_XFER_STATUS_BUSY];
      end
    end
    reg_read(`PG_REG_FW_ADDR, logged);
    check(info[31] && info[4:0] == 5'd8,
          $sformatf("FW_INFO 0x%08h, expected a refusal of core 0's repair port (initiator 8)", info));
    check(logged[31:20] == 12'(32'h200 + last),
          $sformatf("FW_ADDR 0x%08h, expected a write into core %0d's program TCM", logged, last));
    check(refused_while_busy, "the engine's write was refused only after the host's chain had ended");
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[6], $sformatf("IRQ_STATUS 0x%02h, bit 6 clear after a refusal", value));

    // the chain ends without error and its data has arrived
    start = pg_tb_pkg::cycle;
    status = 32'h1;
    while (status[`PG_XFER_STATUS_BUSY] && pg_tb_pkg::cycle - start < 200000)
      reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
    check(status[3:0] == 4'b0010, $sformatf("XFER_0 STATUS 0x%02h after the chain, expected DONE alone", status));
    begin
      logic [31:0] words[$];
      abort_dtcm_words(0, RIGHTS_DEST_OFFSET, RIGHTS_DESCRIPTORS * RIGHTS_MOVE_BYTES / 4, words);
      foreach (words[index])
        if (words[index] !== 32'h7700_0000 + 32'(index)) begin
          fail($sformatf("core 0 data TCM 0x%04h holds 0x%08h after the chain, expected 0x%08h",
                         RIGHTS_DEST_OFFSET + 4 * index, words[index], 32'h7700_0000 + 32'(index)));
          break;
        end
    end

    // the refused engine left the last core's program as the new master rebound it
    abort_read_bundles(last, 0, 8, bundles_after);
    foreach (bundles_before[index])
      check(bundles_after[index] === bundles_before[index],
            $sformatf("core %0d program TCM word %0d changed from 0x%08h to 0x%08h", last, index,
                      bundles_before[index], bundles_after[index]));
  endtask
