  localparam bit [31:0] HOST_STRAP_TABLE = 32'h4567_8000;

  // register offsets that the shared definitions do not carry
  localparam bit [31:0] HOST_FW_ADDR = 32'h0038;
  localparam bit [31:0] HOST_FW_INFO = 32'h003C;
  localparam bit [31:0] HOST_REPAIR_BASE = 32'h1000;
  localparam bit [31:0] HOST_REPAIR_KEY = 32'h0060;

  task automatic expect_register(bit [31:0] offset, bit [31:0] mask, bit [31:0] expected, string name);
    bit [31:0] value;
    reg_read(offset, value);
    check((value & mask) == (expected & mask), $sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h under mask 0x%08h",
                                                         name, offset, value, expected, mask));
  endtask

  task automatic expect_read_write(bit [31:0] offset, bit [31:0] mask, bit [31:0] written, string name);
    reg_write(offset, written);
    expect_register(offset, mask, written, name);
  endtask

  task automatic expect_host_resp(bit [31:0] addr, bit [1:0] expected, string name);
    bit [31:0] value;
    bit [1:0] resp;
    u_host.read32(addr, value, resp);
    check(resp == expected, $sformatf("host read of %s (0x%08h) answered %0d, expected %0d", name, addr, resp, expected));
    u_host.write32(addr, 32'hFFFF_FFFF, resp);
    check(resp == expected, $sformatf("host write of %s (0x%08h) answered %0d, expected %0d", name, addr, resp,
                                      expected));
  endtask

  // a window access, its answer and data checked against the model's address map
  task automatic window_read_check(bit [31:0] addr);
    bit [31:0] value;
    bit [31:0] expected;
    bit [1:0] resp;
    bit unknown;
    int expected_resp;
    expected_resp = model.cluster_read32(-1, addr, expected, unknown);
    window_read(addr, value, resp);
    check(resp == 2'(expected_resp), $sformatf("window read 0x%08h answered %0d, model %0d", addr, resp, expected_resp));
    if (resp == RESP_OKAY_CODE && expected_resp == 0 && !unknown)
      check(value == expected, $sformatf("window read 0x%08h gave 0x%08h, model 0x%08h", addr, value, expected));
  endtask

  task automatic window_write_check(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [1:0] resp;
    int expected_resp;
    expected_resp = model.cluster_write(-1, 16, addr, data, strb);
    window_write(addr, data, strb, resp);
    check(resp == 2'(expected_resp), $sformatf("window write 0x%08h strobes %04b answered %0d, model %0d", addr, strb,
                                               resp, expected_resp));
  endtask

  // reset values and access types of the register block, before any boot
  task automatic host_registers_after_reset();
    bit [31:0] config_value;
    bit [31:0] unused[$];
    config_value = {8'h00, 8'(IRQ_LINES), 8'(NUM_REGS), 4'(NUM_UNITS), 4'(NUM_CORES)};
    expect_register(`PG_REG_ID, '1, `PG_ID_VALUE, "ID");
    expect_register(`PG_REG_CONFIG, 32'h00FF_FFFF, config_value, "CONFIG");
    reg_write(`PG_REG_ID, 32'h0);
    reg_write(`PG_REG_CONFIG, 32'h0);
    expect_register(`PG_REG_ID, '1, `PG_ID_VALUE, "ID after a write");
    expect_register(`PG_REG_CONFIG, 32'h00FF_FFFF, config_value, "CONFIG after a write");
    for (int core = 0; core < 8; core++)
      expect_register(`PG_REG_UNIT_OPS + 4 * core, '1, core < NUM_CORES ? model.unit_ops_word(core) : 32'h0,
                      $sformatf("UNIT_OPS_%0d", core));
    expect_register(`PG_REG_STATUS, 32'h0000_FF07, 32'h0, "STATUS");
    expect_register(`PG_REG_IRQ_STATUS, 32'h7F, 32'h0, "IRQ_STATUS");
    expect_register(`PG_REG_IRQ_ENABLE, 32'h7F, 32'h0, "IRQ_ENABLE");
    expect_read_write(`PG_REG_IRQ_ENABLE, 32'h7F, 32'h2A, "IRQ_ENABLE");
    reg_write(`PG_REG_IRQ_ENABLE, 32'h0);
    expect_register(`PG_REG_BOOT_TABLE, '1, HOST_STRAP_TABLE, "BOOT_TABLE from the strap");
    expect_read_write(`PG_REG_BOOT_TABLE, '1, 32'h4000_0040, "BOOT_TABLE");
    expect_register(`PG_REG_NUM_TASKS, 32'hF, 32'h0, "NUM_TASKS");
    expect_read_write(`PG_REG_NUM_TASKS, 32'hF, 32'h3, "NUM_TASKS");
    reg_write(`PG_REG_NUM_TASKS, 32'h0);
    expect_register(`PG_REG_WIN_BASE, '1, 32'h0, "WIN_BASE");
    reg_write(`PG_REG_WIN_BASE, 32'h1234_5678);
    expect_register(`PG_REG_WIN_BASE, '1, 32'h1234_0000, "WIN_BASE low half");
    reg_write(`PG_REG_WIN_BASE, 32'h0);
    expect_register(`PG_REG_BOOT_CYCLES, '1, 32'h0, "BOOT_CYCLES");
    expect_register(32'h028, 32'h3, 32'h3, "REPAIR_CFG");
    expect_register(32'h02C, '1, 32'h0, "COORD");
    expect_register(32'h030, '1, 32'h0002_0000, "BARRIER_LIMIT");
    expect_read_write(32'h030, '1, 32'h0001_2340, "BARRIER_LIMIT");
    reg_write(32'h030, 32'h0002_0000);
    expect_register(32'h034, '1, 32'h0000_4000, "WATCHDOG_LIMIT");
    expect_register(HOST_FW_ADDR, '1, 32'h0, "FW_ADDR");
    expect_register(HOST_FW_INFO, '1, 32'h0, "FW_INFO");
    for (int task_index = 0; task_index < NUM_CORES; task_index++)
      expect_register(32'h240 + 4 * task_index, 32'h17, 32'h0, $sformatf("TASK_STATE_%0d", task_index));
    for (int source = 0; source < 32; source += 7) begin
      expect_register(32'h600 + 4 * source, 32'hFF, 32'h0, $sformatf("IRQ_ROUTE_%0d", source));
      expect_read_write(32'h600 + 4 * source, 32'hFF, 32'h5A & 32'hF7, $sformatf("IRQ_ROUTE_%0d", source));
      reg_write(32'h600 + 4 * source, 32'h0);
    end
    expect_register(32'h680, '1, 32'h0, "IRQ_PENDING");
    for (int core = 0; core < NUM_CORES; core++)
      for (int offset = 0; offset <= 'h6C; offset += 4)
        expect_register(HOST_REPAIR_BASE + 256 * core + offset, '1, 32'h0,
                        $sformatf("REPAIR_%0d register 0x%02h", core, offset));

    for (int task_index = 0; task_index < NUM_CORES; task_index++) begin
      for (int word = 0; word < 8; word++)
        expect_read_write(`PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * task_index + 4 * word, '1,
                          32'hA500_0000 ^ (task_index << 12) ^ (word << 4) ^ word, $sformatf("TASK_%0d_%0d", task_index, word));
      expect_register(`PG_REG_REMAP_BASE + 4 * task_index, 32'h7, task_index, $sformatf("REMAP_%0d", task_index));
      expect_read_write(`PG_REG_REMAP_BASE + 4 * task_index, 32'h7, (task_index + 1) % NUM_CORES,
                        $sformatf("REMAP_%0d", task_index));
      reg_write(`PG_REG_REMAP_BASE + 4 * task_index, task_index);
    end

    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] value;
      reg_read(core_reg(core, `PG_CORE_STATE), value);
      check(value[4] == 1'b0, $sformatf("core %0d STATE 0x%02h: running before any boot", core, value));
      expect_register(core_reg(core, `PG_CORE_ENTRY), 32'h3FF, 32'h0, $sformatf("CORE_%0d ENTRY", core));
      expect_read_write(core_reg(core, `PG_CORE_ENTRY), 32'h3FF, 32'h2AB, $sformatf("CORE_%0d ENTRY", core));
      reg_write(core_reg(core, `PG_CORE_ENTRY), 32'h0);
      expect_register(core_reg(core, `PG_CORE_VBASE), 32'h3FF, 32'h3C0, $sformatf("CORE_%0d VBASE", core));
      expect_read_write(core_reg(core, `PG_CORE_VBASE), 32'h3FF, 32'h155, $sformatf("CORE_%0d VBASE", core));
      reg_write(core_reg(core, `PG_CORE_VBASE), 32'h3C0);
      reg_write(core_reg(core, `PG_CORE_EPC), 32'h3FF);
      reg_write(core_reg(core, `PG_CORE_CAUSE), 32'hF);
      for (int offset = `PG_CORE_EPC; offset <= `PG_CORE_ECC_STATUS; offset += 4)
        expect_register(core_reg(core, offset), '1, 32'h0, $sformatf("CORE_%0d register 0x%02h", core, offset));
      expect_register(xfer_reg(core, `PG_XFER_DESC), '1, 32'h0, $sformatf("XFER_%0d DESC", core));
      expect_read_write(xfer_reg(core, `PG_XFER_DESC), '1, 32'h4000_0100, $sformatf("XFER_%0d DESC", core));
      reg_write(xfer_reg(core, `PG_XFER_DESC), 32'h0);
      expect_register(xfer_reg(core, `PG_XFER_STATUS), 32'h37, 32'h0, $sformatf("XFER_%0d STATUS", core));
      expect_register(xfer_reg(core, `PG_XFER_ERR_ADDR), '1, 32'h0, $sformatf("XFER_%0d ERR_ADDR", core));
    end

    // unused offsets inside the block read zero; addresses outside the host map answer DECERR
    unused = '{32'h060, 32'h0FC, 32'h2FC, 32'h3FC, 32'h6FC, 32'hA00, 32'h1F00, 32'hFFFC};
    foreach (unused[index]) expect_register(unused[index], '1, 32'h0, "unused offset");
    expect_host_resp(32'h0002_0000, RESP_DECERR_CODE, "the first address past the window");
    expect_host_resp(32'h8000_0000, RESP_DECERR_CODE, "a high address");
  endtask

  // a descriptor chain started by the host: external memory into a data TCM and back out
  task automatic host_transfer(int core);
    bit [31:0] desc;
    bit [31:0] source;
    bit [31:0] target;
    bit [31:0] tcm;
    bit [31:0] value;
    bit ok;
    longint unsigned start;
    desc = 32'h4040_0000 + 32'h100 * core;
    source = 32'h4041_0000 + 32'h100 * core;
    target = 32'h4042_0000 + 32'h100 * core;
    tcm = `PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT) + 'h5000;
    for (int word = 0; word < 16; word++) ext_write32(source + 4 * word, 32'hD000_0000 + (core << 16) + word);
    ext_write32(desc + 0, source);
    ext_write32(desc + 4, tcm);
    ext_write32(desc + 8, 64);
    ext_write32(desc + 12, desc + 16);
    ext_write32(desc + 16, tcm);
    ext_write32(desc + 20, target);
    ext_write32(desc + 24, 48);
    ext_write32(desc + 28, 0);
    reg_write(xfer_reg(core, `PG_XFER_DESC), desc);
    reg_write(xfer_reg(core, `PG_XFER_CTRL), 32'h1);
    start = pg_tb_pkg::cycle;
    ok = 0;
    while (pg_tb_pkg::cycle - start < 20000) begin
      reg_read(xfer_reg(core, `PG_XFER_STATUS), value);
      if (value[1] || value[2]) begin
        ok = 1;
        break;
      end
    end
    check(ok && value[2:0] == 3'b010, $sformatf("core %0d transfer chain: STATUS 0x%02h", core, value));

    // the model learns the chain's effect from the descriptors, not from the design
    for (int word = 0; word < 16; word++) model.dtcm_write32(core, 'h5000 + 4 * word, 32'hD000_0000 + (core << 16) + word);
    for (int beat = 0; beat < 3; beat++) begin
      axi_write_t expected;
      expected.addr = target + 16 * beat;
      expected.strb = 16'hFFFF;
      for (int word = 0; word < 4; word++) begin
        expected.data[32*word+:32] = 32'hD000_0000 + (core << 16) + 4 * beat + word;
        model.ext_write32(target + 16 * beat + 4 * word, expected.data[32*word+:32]);
      end
      model.axi_writes[8 + core].push_back(expected);
    end
  endtask

  task automatic test_host();
    bit ok;
    bit [31:0] value;
    bit [1:0] resp;
    boot_auto <= 1'b0;
    boot_table_addr <= HOST_STRAP_TABLE;
    reset_cluster();
    host_registers_after_reset();

    // boot through the task registers, then the status and events it leaves
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      prog = new(views[core]);
      prog.init_state();
      void'(prog.add2(enc_movi(1, 7 * core + 3), enc_movi(2, 'h4000)));
      void'(prog.add1(enc_stw(1, 2, 8)));
      prog.nops(4);
      prog.finish();
      images[core].take(prog);
      fill_data(images[core], 16, 32'h6000 + core);
      images[core].req[3] = 1'b1;
    end
    boot_cluster(BOOT_REGISTERS);

    // boot registers refuse the host while boot runs; the values written are the ones they hold,
    // so a write that is wrongly taken leaves the boot intact
    u_host.write32(`PG_REG_TASK_BASE, task_word(0, 0), resp);
    check(resp == RESP_DECERR_CODE, $sformatf("TASK_0_0 written during boot answered %0d, expected DECERR", resp));
    u_host.write32(`PG_REG_REMAP_BASE, 32'h0, resp);
    check(resp == RESP_DECERR_CODE, $sformatf("REMAP_0 written during boot answered %0d, expected DECERR", resp));
    run_model();
    wait_boot_done(ok);
    if (!ok) return;
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    reg_read(HOST_FW_INFO, value);
    check(value[31] && value[4:0] == 5'd16 && value[15:8] == 8'd2,
          $sformatf("FW_INFO 0x%08h, expected VALID, initiator 16 and two refusals", value));
    reg_read(HOST_FW_ADDR, value);
    check(value[15:0] == `PG_REG_REMAP_BASE, $sformatf("FW_ADDR 0x%08h, expected the REMAP_0 offset", value));

    // only core k's repair port may write its KEY
    u_host.write32(HOST_REPAIR_BASE + HOST_REPAIR_KEY, 32'h4B45_5931, resp);
    check(resp == RESP_DECERR_CODE, $sformatf("KEY written by the host answered %0d, expected DECERR", resp));
    reg_read(HOST_FW_INFO, value);
    check(value[31] && value[15:8] == 8'd3, $sformatf("FW_INFO 0x%08h, expected three refusals", value));
    reg_write(HOST_FW_INFO, 32'h8000_0000);
    expect_register(HOST_FW_INFO, 32'h8000_FF00, 32'h0, "FW_INFO after clearing VALID");
    reg_read(`PG_REG_STATUS, value);
    check(value[2:0] == 3'b010, $sformatf("STATUS 0x%08h after boot, expected DONE only", value));
    reg_read(`PG_REG_BOOT_CYCLES, value);
    check(value > 0, "BOOT_CYCLES is zero after a boot");
    for (int task_index = 0; task_index < NUM_CORES; task_index++)
      for (int word = 0; word < 8; word++)
        expect_register(`PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * task_index + 4 * word, '1, task_word(task_index, word),
                        $sformatf("TASK_%0d_%0d after boot", task_index, word));
    expect_register(`PG_REG_NUM_TASKS, 32'hF, NUM_CORES, "NUM_TASKS after boot");

    // events and the host interrupt line
    expect_register(`PG_REG_IRQ_STATUS, 32'h7F, 32'h45, "IRQ_STATUS after boot and refusals");
    reg_write(`PG_REG_IRQ_STATUS, 32'h40);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b0, "irq_host high with no event enabled");
    reg_write(`PG_REG_IRQ_ENABLE, 32'h1);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b1, "irq_host low with boot done enabled and pending");
    reg_write(`PG_REG_IRQ_STATUS, 32'h1);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b0, "irq_host still high after boot done was cleared");
    expect_register(`PG_REG_IRQ_STATUS, 32'h7F, 32'h04, "IRQ_STATUS after clearing bit 0");
    reg_write(`PG_REG_IRQ_ENABLE, 32'h4);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b1, "irq_host low with all tasks ended enabled and pending");
    reg_write(`PG_REG_IRQ_STATUS, 32'h4);
    repeat (4) @(posedge clk);
    check(irq_host === 1'b0, "irq_host still high after all tasks ended was cleared");
    reg_write(`PG_REG_IRQ_ENABLE, 32'h0);

    // the window into every kind of target, read and written, against the model's map
    u_mem.set_error_line(32'h4030_1000, RESP_SLVERR_CODE);
    model.ext_error_addr(32'h4030_1000, 2);
    u_mem.set_error_line(32'h4030_1010, RESP_DECERR_CODE);
    model.ext_error_addr(32'h4030_1010, 3);
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] dtcm;
      bit [31:0] ptcm;
      dtcm = `PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT);
      ptcm = `PG_ADDR_PTCM_BASE + (core << `PG_WINDOW_SHIFT);
      window_write_check(dtcm + 'h4000, 32'h1357_0000 + core, 4'hF);
      window_write_check(dtcm + 'h4004, 32'h2468_0000 + core, 4'b0011);
      window_write_check(dtcm + 'h4008, 32'h3579_0000 + core, 4'b1000);
      window_read_check(dtcm + 'h4000);
      window_read_check(dtcm + 'h4004);
      window_read_check(dtcm + 'h4008);
      window_read_check(dtcm + DATA_DST + 4);
      window_read_check(dtcm + 'hFEFC);
      window_read_check(dtcm + 'h1_0000);
      window_write_check(`PG_ADDR_TASK_BASE + (core << `PG_WINDOW_SHIFT) + 'h400C, 32'h4680_0000 + core, 4'hF);
      window_read_check(dtcm + 'h400C);
      for (int slot = 0; slot < 8; slot++) window_read_check(ptcm + 32 + 4 * slot);
      window_read_check(ptcm);
      window_write_check(ptcm + 64, 32'h0, 4'hF);
      window_read_check(ptcm + 64);
      window_read_check(ptcm + 32'h8000);
    end
    window_read_check(`PG_ADDR_DTCM_BASE + (NUM_CORES << `PG_WINDOW_SHIFT));
    window_read_check(`PG_ADDR_DTCM_BASE + (8 << `PG_WINDOW_SHIFT));
    window_read_check(`PG_ADDR_PTCM_BASE + (NUM_CORES << `PG_WINDOW_SHIFT));
    window_read_check(`PG_ADDR_OWN_BASE + 'h100);
    window_write_check(`PG_ADDR_OWN_BASE + 'h100, 32'h1, 4'hF);
    window_read_check(`PG_ADDR_CSR_BASE + `PG_REG_ID);
    window_read_check(`PG_ADDR_CSR_BASE + `PG_REG_CONFIG);
    window_read_check(`PG_ADDR_CSR_BASE + `PG_REG_BOOT_TABLE);
    window_read_check(`PG_ADDR_CSR_BASE + 32'h1_0000);
    window_read_check(32'h0100_0000);
    window_read_check(32'h3800_0000);
    window_write_check(32'h3800_0000, 32'h1, 4'hF);
    window_write_check(32'h4030_0000, 32'h1122_3344, 4'hF);
    window_write_check(32'h4030_0004, 32'h5566_7788, 4'b0010);
    window_write_check(32'h4030_000C, 32'h99AA_BBCC, 4'b1100);
    window_read_check(32'h4030_0000);
    window_read_check(32'h4030_0004);
    window_read_check(32'h4030_000C);
    window_write_check(32'h4030_1004, 32'h1, 4'hF);
    window_read_check(32'h4030_1004);
    window_write_check(32'h4030_1018, 32'h1, 4'hF);
    window_read_check(32'h4030_1018);
    skip_ext_line[28'h4030_100] = 1'b1;
    skip_ext_line[28'h4030_101] = 1'b1;

    host_transfer(0);
    if (NUM_CORES > 1) host_transfer(NUM_CORES - 1);
    compare_all();
  endtask
