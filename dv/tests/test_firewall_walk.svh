  // Every register of the map read and written from the host, the debug module, core 0's
  // repair port and core 0's load-store port, each outcome against the access-rights table as
  // written below. The host walks with no boot running and the cores halted, during boot, and
  // while the cores run; the debug module with the cores halted and while they run; the repair
  // port in transfers that the host starts; the load-store port while its core runs. A write
  // puts back what the read returned, and zero into W1S, W1C and WO registers, so an accepted
  // write changes nothing.

  localparam int WALK_RO = 0;
  localparam int WALK_RW = 1;
  localparam int WALK_W1S = 2;
  localparam int WALK_W1C = 3;
  localparam int WALK_WO = 4;
  localparam int WALK_UNUSED = 5;

  // which rule of the rights table governs a register
  localparam int RULE_ANY = 0;
  localparam int RULE_NO_BOOT = 1;
  localparam int RULE_NO_BOOT_HALTED = 2;
  localparam int RULE_FMAP = 3;
  localparam int RULE_KEY = 4;

  localparam int WALK_HOST = 0;
  localparam int WALK_DEBUG = 1;
  localparam int WALK_LSU = 2;

  typedef struct {
    int offset;
    int access;
    int rule;
    int core;
    string name;
  } walk_reg_t;

  walk_reg_t walk_regs[$];

  function automatic void walk_add(int offset, int access, int rule, int core, string name);
    walk_regs.push_back('{offset, access, rule, core, name});
  endfunction

  // the register tables of the interface chapter
  function automatic void walk_build();
    walk_regs.delete();
    walk_add('h000, WALK_RO, RULE_ANY, -1, "ID");
    walk_add('h004, WALK_RO, RULE_ANY, -1, "CONFIG");
    walk_add('h008, WALK_W1S, RULE_ANY, -1, "CTRL");
    walk_add('h00C, WALK_RO, RULE_ANY, -1, "STATUS");
    walk_add('h010, WALK_W1C, RULE_ANY, -1, "IRQ_STATUS");
    walk_add('h014, WALK_RW, RULE_ANY, -1, "IRQ_ENABLE");
    walk_add('h018, WALK_RW, RULE_NO_BOOT, -1, "BOOT_TABLE");
    walk_add('h01C, WALK_RW, RULE_NO_BOOT, -1, "NUM_TASKS");
    walk_add('h020, WALK_RW, RULE_ANY, -1, "WIN_BASE");
    walk_add('h024, WALK_RO, RULE_ANY, -1, "BOOT_CYCLES");
    walk_add('h028, WALK_RW, RULE_NO_BOOT, -1, "REPAIR_CFG");
    walk_add('h02C, WALK_RO, RULE_ANY, -1, "COORD");
    walk_add('h030, WALK_RW, RULE_NO_BOOT, -1, "BARRIER_LIMIT");
    walk_add('h034, WALK_RW, RULE_NO_BOOT, -1, "WATCHDOG_LIMIT");
    walk_add('h038, WALK_RO, RULE_ANY, -1, "FW_ADDR");
    walk_add('h03C, WALK_W1C, RULE_ANY, -1, "FW_INFO");
    for (int core = 0; core < NUM_CORES; core++) walk_add('h040 + 4 * core, WALK_RO, RULE_ANY, core, "UNIT_OPS");
    walk_add('h0A0, WALK_UNUSED, RULE_ANY, -1, "unused");
    for (int task_index = 0; task_index < NUM_CORES; task_index++)
      for (int word = 0; word < 8; word++)
        walk_add('h100 + 32 * task_index + 4 * word, WALK_RW, RULE_NO_BOOT, -1, $sformatf("TASK_%0d_%0d", task_index, word));
    for (int task_index = 0; task_index < NUM_CORES; task_index++) begin
      walk_add('h200 + 4 * task_index, WALK_RW, RULE_NO_BOOT, -1, "REMAP");
      walk_add('h240 + 4 * task_index, WALK_RO, RULE_ANY, -1, "TASK_STATE");
    end
    walk_add('h2F0, WALK_UNUSED, RULE_ANY, -1, "unused");
    for (int core = 0; core < NUM_CORES; core++) begin
      int base;
      base = 'h400 + 64 * core;
      walk_add(base + 'h00, WALK_W1S, RULE_NO_BOOT, core, "CORE CTRL");
      walk_add(base + 'h04, WALK_RO, RULE_ANY, core, "CORE STATE");
      walk_add(base + 'h08, WALK_RW, RULE_NO_BOOT, core, "CORE ENTRY");
      walk_add(base + 'h0C, WALK_RW, RULE_ANY, core, "CORE VBASE");
      for (int word = 'h10; word <= 'h38; word += 4) walk_add(base + word, WALK_RO, RULE_ANY, core, "CORE counter");
      walk_add(base + 'h3C, WALK_W1C, RULE_ANY, core, "CORE ECC_STATUS");
    end
    for (int source = 0; source < 32; source++) walk_add('h600 + 4 * source, WALK_RW, RULE_ANY, -1, "IRQ_ROUTE");
    walk_add('h680, WALK_W1C, RULE_ANY, -1, "IRQ_PENDING");
    walk_add('h700, WALK_UNUSED, RULE_ANY, -1, "unused");
    for (int core = 0; core < NUM_CORES; core++) begin
      int base;
      base = 'h800 + 32 * core;
      walk_add(base + 'h0, WALK_RW, RULE_NO_BOOT, core, "XFER DESC");
      walk_add(base + 'h4, WALK_W1S, RULE_NO_BOOT, core, "XFER CTRL");
      walk_add(base + 'h8, WALK_RO, RULE_ANY, core, "XFER STATUS");
      walk_add(base + 'hC, WALK_RO, RULE_ANY, core, "XFER ERR_ADDR");
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      int base;
      base = 'h1000 + 256 * core;
      walk_add(base + 'h00, WALK_RW, RULE_FMAP, core, "FMAP_OP");
      walk_add(base + 'h04, WALK_RW, RULE_FMAP, core, "FMAP_MUX");
      for (int consumer = 0; consumer < 8; consumer++)
        walk_add(base + 'h08 + 4 * consumer, WALK_RW, RULE_FMAP, core, $sformatf("FMAP_PATH_%0d", consumer));
      walk_add(base + 'h40, WALK_RO, RULE_ANY, core, "DEFECT");
      walk_add(base + 'h44, WALK_RW, RULE_NO_BOOT_HALTED, core, "ROUTER");
      for (int word = 'h48; word <= 'h5C; word += 4) walk_add(base + word, WALK_RO, RULE_ANY, core, "REPAIR counter");
      walk_add(base + 'h60, WALK_WO, RULE_KEY, core, "KEY");
      walk_add(base + 'h64, WALK_W1S, RULE_NO_BOOT_HALTED, core, "REPAIR_CTRL");
      walk_add(base + 'h68, WALK_RO, RULE_ANY, core, "REPAIR_STATUS");
      walk_add(base + 'h6C, WALK_RW, RULE_NO_BOOT_HALTED, core, "REBIND_LEN");
    end
    walk_add('h2000, WALK_UNUSED, RULE_ANY, -1, "unused");
    walk_add('hFFFC, WALK_UNUSED, RULE_ANY, -1, "unused");
  endfunction

  // the rights table for the host and the debug module; a load-store port writes nothing in
  // the register block, and RO registers and unused offsets accept every other initiator
  function automatic bit walk_allowed(int initiator, walk_reg_t entry, bit boot_running, bit [7:0] halted);
    if (initiator == WALK_LSU) return 1'b0;
    if (entry.access == WALK_RO || entry.access == WALK_UNUSED) return 1'b1;
    case (entry.rule)
      RULE_NO_BOOT: return !boot_running;
      RULE_NO_BOOT_HALTED, RULE_FMAP: return !boot_running && halted[entry.core];
      RULE_KEY: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit [31:0] walk_value(walk_reg_t entry, bit [31:0] read_value);
    return (entry.access == WALK_RW || entry.access == WALK_RO || entry.access == WALK_UNUSED) ? read_value : 32'h0;
  endfunction

  // FW_INFO after one write: one more refusal by the initiator, or none
  task automatic walk_check_log(bit refused, int axi_id, bit [31:0] addr, string what);
    bit [31:0] info;
    bit [31:0] logged;
    reg_read(`PG_REG_FW_INFO, info);
    if (!refused) begin
      check(!info[31] && info[15:8] == 0, $sformatf("%s: FW_INFO 0x%08h after an accepted write", what, info));
      return;
    end
    reg_read(`PG_REG_FW_ADDR, logged);
    check(info[31] && info[15:8] == 1 && info[4:0] == 5'(axi_id) && logged == addr,
          $sformatf("%s: FW_INFO 0x%08h FW_ADDR 0x%08h, expected one refusal of initiator %0d at 0x%08h", what, info,
                    logged, axi_id, addr));
    reg_read(`PG_REG_IRQ_STATUS, info);
    check(info[6], $sformatf("%s: IRQ_STATUS 0x%02h, bit 6 clear after a refusal", what, info));
    reg_write(`PG_REG_FW_INFO, 32'h8000_0000);
    reg_write(`PG_REG_IRQ_STATUS, 32'h40);
  endtask

  task automatic walk_host(bit boot_running, bit [7:0] halted, string when, output int refused);
    refused = 0;
    foreach (walk_regs[index]) begin
      walk_reg_t entry;
      bit [31:0] value;
      bit [1:0] resp;
      bit allowed;
      string what;
      entry = walk_regs[index];
      what = $sformatf("host, %s, %s at 0x%04h", when, entry.name, entry.offset);
      u_host.read32(32'(entry.offset), value, resp);
      check(resp == RESP_OKAY_CODE, $sformatf("%s: read answered %0d", what, resp));
      if (entry.access == WALK_UNUSED || entry.access == WALK_WO)
        check(value == 32'h0, $sformatf("%s: read 0x%08h, expected zero", what, value));
      allowed = walk_allowed(WALK_HOST, entry, boot_running, halted);
      u_host.write32(32'(entry.offset), walk_value(entry, value), resp);
      check(resp == (allowed ? RESP_OKAY_CODE : RESP_DECERR_CODE),
            $sformatf("%s: write answered %0d, the rights table %s it", what, resp, allowed ? "accepts" : "refuses"));
      if (!allowed) refused++;
      walk_check_log(!allowed, 16, `PG_ADDR_CSR_BASE + 32'(entry.offset), what);
    end
  endtask

  task automatic walk_debug(bit boot_running, bit [7:0] halted, string when);
    foreach (walk_regs[index]) begin
      walk_reg_t entry;
      bit [31:0] value;
      bit [31:0] result;
      bit [1:0] status;
      bit allowed;
      string what;
      entry = walk_regs[index];
      what = $sformatf("debug module, %s, %s at 0x%04h", when, entry.name, entry.offset);
      dbg_run(`PG_DBG_OP_MEM_READ, `PG_ADDR_CSR_BASE + 32'(entry.offset), 32'h0, status, value);
      check(status == `PG_DBG_OK, $sformatf("%s: MEM_READ ended with STATUS %0d", what, status));
      if (entry.access == WALK_UNUSED || entry.access == WALK_WO)
        check(value == 32'h0, $sformatf("%s: read 0x%08h, expected zero", what, value));
      allowed = walk_allowed(WALK_DEBUG, entry, boot_running, halted);
      dbg_run(`PG_DBG_OP_MEM_WRITE, `PG_ADDR_CSR_BASE + 32'(entry.offset), walk_value(entry, value), status, result);
      check(status == (allowed ? `PG_DBG_OK : `PG_DBG_ERROR),
            $sformatf("%s: MEM_WRITE ended with STATUS %0d, the rights table %s it", what, status,
                      allowed ? "accepts" : "refuses"));
      walk_check_log(!allowed, 17, `PG_ADDR_CSR_BASE + 32'(entry.offset), what);
    end
  endtask

  // core 0's repair port in a transfer that the host starts, with the host's rights: one
  // transfer per 16-byte beat of the register block whose four words are all in the walk, then
  // a bundle pair into core 0's program TCM, a data TCM line and a defect record line. A
  // refused beat stops the transfer with DECERR at the beat's address
  task automatic walk_xfer_beat(bit [31:0] dest, bit [31:0] words[4], bit allowed, string what, output bit ok);
    bit [31:0] source;
    bit [31:0] descriptor;
    bit [31:0] status;
    bit [31:0] value;
    longint unsigned start;
    source = SCRATCH_AREA + 32'h900;
    descriptor = SCRATCH_AREA + 32'h800;
    for (int word = 0; word < 4; word++) ext_write32(source + 32'(4 * word), words[word]);
    ext_write32(descriptor, source);
    ext_write32(descriptor + 4, dest);
    ext_write32(descriptor + 8, 32'd16);
    ext_write32(descriptor + 12, 32'h0);
    reg_write(xfer_reg(0, `PG_XFER_DESC), descriptor);
    reg_write(xfer_reg(0, `PG_XFER_CTRL), 32'h1);
    start = pg_tb_pkg::cycle;
    status = 32'h1;
    while (status[0] && pg_tb_pkg::cycle - start < 20000) reg_read(xfer_reg(0, `PG_XFER_STATUS), status);
    ok = !status[0];
    check(ok, $sformatf("%s: transfer still busy, STATUS 0x%02h", what, status));
    if (!ok) return;
    if (allowed) begin
      check(status[2:1] == 2'b01, $sformatf("%s: STATUS 0x%02h, the host's rights accept the beat", what, status));
      walk_check_log(1'b0, 8, dest, what);
      if (status[2]) reg_write(`PG_REG_FW_INFO, 32'h8000_0000);
    end else begin
      check(status[2:1] == 2'b10 && status[5:4] == RESP_DECERR_CODE,
            $sformatf("%s: STATUS 0x%02h, expected ERROR with DECERR for a refused beat", what, status));
      reg_read(xfer_reg(0, `PG_XFER_ERR_ADDR), value);
      check(value == dest, $sformatf("%s: ERR_ADDR 0x%08h, expected the beat at 0x%08h", what, value, dest));
      walk_check_log(1'b1, 8, dest, what);
    end
    reg_write(`PG_REG_IRQ_STATUS, 32'h60);
  endtask

  task automatic walk_xfer(string when);
    int beats[int];
    foreach (walk_regs[index]) begin
      int beat;
      beat = walk_regs[index].offset & ~'hF;
      beats[beat] = beats.exists(beat) ? beats[beat] + 1 : 1;
    end
    foreach (beats[beat]) begin
      bit [31:0] words[4];
      bit allowed;
      bit ok;
      bit [1:0] resp;
      if (beats[beat] != 4) continue;
      allowed = 1'b1;
      foreach (walk_regs[index]) begin
        walk_reg_t entry;
        bit [31:0] value;
        entry = walk_regs[index];
        if ((entry.offset & ~'hF) != beat) continue;
        u_host.read32(32'(entry.offset), value, resp);
        words[(entry.offset >> 2) & 3] = walk_value(entry, value);
        if (!walk_allowed(WALK_HOST, entry, 1'b0, 8'hFF)) allowed = 1'b0;
      end
      walk_xfer_beat(`PG_ADDR_CSR_BASE + 32'(beat), words, allowed,
                     $sformatf("repair port 0 with the host's rights, %s, beat 0x%04h", when, beat), ok);
      if (!ok) return;
    end
  endtask

  // core 0 loads every register and halts, then stores into every register and halts
  function automatic pg_program build_walk_lsu(output int store_entry);
    pg_program prog;
    int region;
    prog = new(views[0]);
    void'(prog.add1(enc_movi(5, 0)));
    for (int pass = 0; pass < 2; pass++) begin
      region = -1;
      if (pass == 1) store_entry = prog.size();
      foreach (walk_regs[index]) begin
        int offset;
        offset = walk_regs[index].offset;
        if (offset - region < 0 || offset - region > 508) begin
          region = offset & ~'h1FF;
          prog.load_constant(1, `PG_ADDR_CSR_BASE + 32'(region));
        end
        if (pass == 0) void'(prog.add1(enc_ldw(4, 1, offset - region)));
        else void'(prog.add1(enc_stw(5, 1, offset - region)));
      end
      void'(prog.add1(enc_halt()));
      prog.nops(2);
    end
    return prog;
  endfunction

  // a core that spins on a branch to itself
  function automatic pg_program build_walk_spin(int core);
    pg_program prog;
    prog = new(views[core]);
    void'(prog.add1(enc_movi(1, 1)));
    prog.put(prog.size(), 0, enc_br(0));
    prog.nops(2);
    return prog;
  endfunction

  task automatic walk_wait_halted(int core, string what, output bit ok);
    bit [31:0] state;
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    state = '0;
    while (!state[5] && pg_tb_pkg::cycle - start < 100000) begin
      reg_read(core_reg(core, `PG_CORE_STATE), state);
      repeat (16) @(posedge clk);
    end
    ok = state[5];
    check(ok, $sformatf("%s: core %0d not halted, STATE 0x%02h", what, core, state));
  endtask

  task automatic test_firewall_walk();
    bit ok;
    bit [31:0] value;
    int refused;
    int store_entry;
    int stores;
    bit [7:0] all_halted;
    watchdog_limit = 3_000_000;
    walk_build();
    all_halted = '1;
    note($sformatf("%0d registers in the walk", walk_regs.size()));

    // no boot, every core halted
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    walk_host(1'b0, all_halted, "no boot, cores halted", refused);
    check(refused == NUM_CORES, $sformatf("host walk with no boot: %0d refusals, the KEY words are %0d", refused,
                                          NUM_CORES));
    dbg_open(ok);
    if (ok) walk_debug(1'b0, all_halted, "no boot, cores halted");
    walk_xfer("no boot, cores halted");
    begin
      bit [31:0] words[4];
      words = '{32'h0, 32'h0, 32'h0, 32'h0};
      walk_xfer_beat(`PG_ADDR_PTCM_BASE + 32'h40, words, 1'b1, "repair port 0 with the host's rights, low half of bundle 2 of core 0", ok);
      walk_xfer_beat(`PG_ADDR_PTCM_BASE + 32'h50, words, 1'b1, "repair port 0 with the host's rights, high half of bundle 2 of core 0", ok);
      walk_xfer_beat(`PG_ADDR_DTCM_BASE + (32'(NUM_CORES - 1) << `PG_WINDOW_SHIFT) + 32'h3000, words, 1'b1,
                     "repair port 0 with the host's rights, data TCM line of the last core", ok);
      walk_xfer_beat(`PG_ADDR_DTCM_BASE + (32'(NUM_CORES - 1) << `PG_WINDOW_SHIFT) + 32'hFF80, words, 1'b1,
                     "repair port 0 with the host's rights, defect record line of the last core", ok);
    end

    // during a boot kept long by slow external memory
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_walk_spin(core));
      images[core].req[3] = 1'b1;
    end
    u_mem.set_latency(20000, 20000);
    boot_cluster(BOOT_FETCH);
    walk_host(1'b1, all_halted, "during boot", refused);
    reg_read(`PG_REG_STATUS, value);
    check(value[0], $sformatf("boot ended during the host walk (STATUS 0x%08h), the walk assumed it running", value));
    u_mem.set_latency(2, 2);

    // the cores spin after boot
    wait_boot_done(ok);
    if (!ok) return;
    walk_host(1'b0, 8'h00, "cores running", refused);
    walk_debug(1'b0, 8'h00, "cores running");

    // core 0's load-store port: every load answered, every store refused
    setup_environment();
    u_mem.clear_memory();
    images.delete();
    begin
      pg_task_image image;
      image = new(0);
      image.take(build_walk_lsu(store_entry));
      images.push_back(image);
    end
    boot_cluster(BOOT_FETCH);
    wait_boot_done(ok);
    if (!ok) return;
    walk_wait_halted(0, "after the loads", ok);
    if (!ok) return;
    reg_read(core_reg(0, `PG_CORE_ECC_STATUS), value);
    check(!value[1], $sformatf("core 0 ECC_STATUS 0x%0h after loads of every register: a load was refused", value));
    reg_read(`PG_REG_FW_INFO, value);
    check(!value[31] && value[15:8] == 0, $sformatf("FW_INFO 0x%08h after the loads", value));
    reg_write(core_reg(0, `PG_CORE_ENTRY), 32'(store_entry));
    reg_write(core_reg(0, `PG_CORE_CTRL), 32'h1);
    repeat (16) @(posedge clk);
    walk_wait_halted(0, "after the stores", ok);
    if (!ok) return;
    stores = walk_regs.size();
    reg_read(`PG_REG_FW_INFO, value);
    check(value[31] && value[15:8] == 8'((stores > 255) ? 255 : stores) && value[4:0] == 5'd0,
          $sformatf("FW_INFO 0x%08h after %0d stores of core 0, expected every one refused", value, stores));
    reg_read(`PG_REG_FW_ADDR, value);
    check(value == `PG_ADDR_CSR_BASE + 32'(walk_regs[$].offset),
          $sformatf("FW_ADDR 0x%08h, expected the last store at 0x%08h", value, `PG_ADDR_CSR_BASE + walk_regs[$].offset));
    reg_read(core_reg(0, `PG_CORE_ECC_STATUS), value);
    check(value[1], $sformatf("core 0 ECC_STATUS 0x%0h: the refused stores raised no bus error", value));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[6], $sformatf("IRQ_STATUS 0x%02h: bit 6 clear after the refused stores", value));
  endtask
