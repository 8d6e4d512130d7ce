  // Writes of RO registers, unused offsets and DUP_CTRL and DUP_STATUS of every REPAIR_k block
  // from the host, the debug module, a host-started chain on the last core's repair port and the
  // cores' load-store ports, with no boot running and during boot, each outcome from the model's
  // rights. A repair port writes the register block with its own rights only in its fault map
  // and KEY, so the chain here carries the host's rights.

  localparam int REGS_RIGHTS_RO = 0;
  localparam int REGS_RIGHTS_UNUSED = 1;
  localparam int REGS_RIGHTS_DUP_CTRL = 2;
  localparam int REGS_RIGHTS_DUP_STATUS = 3;
  localparam int REGS_RIGHTS_CONTROL = 4;

  // the data images keep the boot's loads queued at the manager while the host and the debug
  // module write
  localparam int REGS_RIGHTS_LATENCY = 40000;
  localparam int REGS_RIGHTS_DATA_WORDS = 1024;
  localparam int REGS_RIGHTS_DESC_OFFSET = 'h8000;
  localparam int REGS_RIGHTS_SOURCE_OFFSET = 'h8400;
  localparam int REGS_RIGHTS_MOVE_OFFSET = 'h9000;
  localparam bit [31:0] REGS_RIGHTS_SLOW_SOURCE = SCRATCH_AREA + 32'h2000;
  localparam bit [31:0] REGS_RIGHTS_DUP_ENABLE = 32'h1 << `PG_DUP_CTRL_ENABLE;
  localparam bit [31:0] REGS_RIGHTS_DUP_HALT = 32'h1 << `PG_DUP_CTRL_HALT;
  localparam bit [31:0] REGS_RIGHTS_DUP_CLEAR = 32'h1 << `PG_DUP_CLEAR_MISMATCH | 32'h1 << `PG_DUP_CLEAR_HALTED |
                                                32'h1 << `PG_DUP_CLEAR_PARTICIPANTS;

  // unused offsets of every build: gaps between the cluster registers, the tables and the blocks
  localparam int REGS_RIGHTS_UNUSED_OFFSETS[13] = '{'h060, 'h0FC, 'h220, 'h260, 'h3FC, 'h684, 'h6FC, 'h7FC, 'h900,
                                                    'hFFC, 'h1800, 'h4000, 'hFFFC};
  localparam int REGS_RIGHTS_REPAIR_UNUSED[4] = '{'h28, 'h3C, 'h8C, 'hFC};

  typedef struct {
    int offset;
    int kind;
    bit steady;
    bit debug;
    string name;
  } regs_rights_entry_t;

  regs_rights_entry_t regs_rights_list[$];

  function automatic void regs_rights_add(int offset, int kind, bit steady, bit debug, string name);
    regs_rights_list.push_back('{offset, kind, steady, debug, name});
  endfunction

  function automatic void regs_rights_build();
    int last;
    last = NUM_CORES - 1;
    regs_rights_list.delete();

    // cluster registers
    regs_rights_add(`PG_REG_ID, REGS_RIGHTS_RO, 1, 1, "ID");
    regs_rights_add(`PG_REG_CONFIG, REGS_RIGHTS_RO, 1, 0, "CONFIG");
    regs_rights_add(`PG_REG_STATUS, REGS_RIGHTS_RO, 0, 1, "STATUS");
    regs_rights_add(`PG_REG_BOOT_CYCLES, REGS_RIGHTS_RO, 0, 0, "BOOT_CYCLES");
    regs_rights_add(`PG_REG_COORD, REGS_RIGHTS_RO, 0, 0, "COORD");
    regs_rights_add(`PG_REG_FW_ADDR, REGS_RIGHTS_RO, 1, 0, "FW_ADDR");
    foreach (REGS_RIGHTS_UNUSED_OFFSETS[index])
      regs_rights_add(REGS_RIGHTS_UNUSED_OFFSETS[index], REGS_RIGHTS_UNUSED, 1,
                      index == 0 || index == $size(REGS_RIGHTS_UNUSED_OFFSETS) - 1, "unused");

    // rights that depend on boot, as a contrast
    regs_rights_add(`PG_REG_NUM_TASKS, REGS_RIGHTS_CONTROL, 0, 1, "NUM_TASKS");
    regs_rights_add(repair_reg(0, `PG_REP_KEY), REGS_RIGHTS_CONTROL, 1, 1, "KEY_0");
    regs_rights_add(repair_reg(last, `PG_REP_FMAP_OP), REGS_RIGHTS_CONTROL, 0, 0, "FMAP_OP");
    regs_rights_add(repair_reg(last, `PG_REP_ROUTER), REGS_RIGHTS_CONTROL, 0, 0, "ROUTER");

    for (int core = 0; core < NUM_CORES; core++) begin
      bit edge_core;
      edge_core = core == 0 || core == last;
      regs_rights_add(`PG_REG_UNIT_OPS + 4 * core, REGS_RIGHTS_RO, 1, 0, $sformatf("UNIT_OPS_%0d", core));
      regs_rights_add(`PG_REG_TASK_STATE + 4 * core, REGS_RIGHTS_RO, 0, 0, $sformatf("TASK_STATE_%0d", core));

      // CORE_k
      regs_rights_add(core_reg(core, `PG_CORE_STATE), REGS_RIGHTS_RO, 0, edge_core, $sformatf("CORE_%0d STATE", core));
      regs_rights_add(core_reg(core, `PG_CORE_EPC), REGS_RIGHTS_RO, 1, 0, $sformatf("CORE_%0d EPC", core));
      regs_rights_add(core_reg(core, `PG_CORE_CAUSE), REGS_RIGHTS_RO, 1, 0, $sformatf("CORE_%0d CAUSE", core));
      regs_rights_add(core_reg(core, `PG_CORE_CYCLES), REGS_RIGHTS_RO, 0, 0, $sformatf("CORE_%0d CYCLES", core));
      regs_rights_add(core_reg(core, `PG_CORE_BUNDLES), REGS_RIGHTS_RO, 1, 0, $sformatf("CORE_%0d BUNDLES", core));
      for (int word = `PG_CORE_INTERLOCK; word <= `PG_CORE_HOLD_EXT; word += 4)
        regs_rights_add(core_reg(core, word), REGS_RIGHTS_RO, 0, 0, $sformatf("CORE_%0d count 0x%02h", core, word));
      regs_rights_add(core_reg(core, `PG_CORE_ECC_COUNT), REGS_RIGHTS_RO, 1, 0, $sformatf("CORE_%0d ECC_COUNT", core));
      regs_rights_add(core_reg(core, `PG_CORE_ECC_ADDR), REGS_RIGHTS_RO, 1, 0, $sformatf("CORE_%0d ECC_ADDR", core));

      // XFER_k
      regs_rights_add(xfer_reg(core, `PG_XFER_STATUS), REGS_RIGHTS_RO, 0, edge_core,
                      $sformatf("XFER_%0d STATUS", core));
      regs_rights_add(xfer_reg(core, `PG_XFER_ERR_ADDR), REGS_RIGHTS_RO, 0, 0, $sformatf("XFER_%0d ERR_ADDR", core));
      regs_rights_add(xfer_reg(core, 'h10), REGS_RIGHTS_UNUSED, 1, 0, $sformatf("XFER_%0d unused 0x10", core));
      regs_rights_add(xfer_reg(core, 'h1C), REGS_RIGHTS_UNUSED, 1, 0, $sformatf("XFER_%0d unused 0x1C", core));

      // REPAIR_k
      regs_rights_add(repair_reg(core, `PG_REP_DEFECT), REGS_RIGHTS_RO, 0, 0, $sformatf("REPAIR_%0d DEFECT", core));
      regs_rights_add(repair_reg(core, `PG_REP_REROUTES), REGS_RIGHTS_RO, 1, 0, $sformatf("REPAIR_%0d REROUTES", core));
      regs_rights_add(repair_reg(core, `PG_REP_FALLBACK), REGS_RIGHTS_RO, 1, 0,
                      $sformatf("REPAIR_%0d FALLBACK_CYCLES", core));
      regs_rights_add(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), REGS_RIGHTS_RO, 1, 0,
                      $sformatf("REPAIR_%0d FALLBACK_UNMARKED", core));
      regs_rights_add(repair_reg(core, `PG_REP_ENGINE_MARKED), REGS_RIGHTS_RO, 0, 0,
                      $sformatf("REPAIR_%0d ENGINE_MARKED", core));
      regs_rights_add(repair_reg(core, `PG_REP_ENGINE_CYCLES), REGS_RIGHTS_RO, 0, 0,
                      $sformatf("REPAIR_%0d ENGINE_CYCLES", core));
      regs_rights_add(repair_reg(core, `PG_REP_SELFTEST_CYCLES), REGS_RIGHTS_RO, 0, 0,
                      $sformatf("REPAIR_%0d SELFTEST_CYCLES", core));
      regs_rights_add(repair_reg(core, `PG_REP_REPAIR_STATUS), REGS_RIGHTS_RO, 0, 0,
                      $sformatf("REPAIR_%0d REPAIR_STATUS", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_CTRL), REGS_RIGHTS_DUP_CTRL, 1, edge_core,
                      $sformatf("REPAIR_%0d DUP_CTRL", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_STATUS), REGS_RIGHTS_DUP_STATUS, 1, edge_core,
                      $sformatf("REPAIR_%0d DUP_STATUS", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_PAIRS), REGS_RIGHTS_RO, 1, edge_core,
                      $sformatf("REPAIR_%0d DUP_PAIRS", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_MISMATCHES), REGS_RIGHTS_RO, 1, 0,
                      $sformatf("REPAIR_%0d DUP_MISMATCHES", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_RECORD), REGS_RIGHTS_RO, 1, 0,
                      $sformatf("REPAIR_%0d DUP_RECORD", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_SUSPECT), REGS_RIGHTS_RO, 1, 0,
                      $sformatf("REPAIR_%0d DUP_SUSPECT", core));
      regs_rights_add(repair_reg(core, `PG_REP_DUP_PARTICIPANTS), REGS_RIGHTS_RO, 1, 0,
                      $sformatf("REPAIR_%0d DUP_PARTICIPANTS", core));
      foreach (REGS_RIGHTS_REPAIR_UNUSED[index])
        regs_rights_add(repair_reg(core, REGS_RIGHTS_REPAIR_UNUSED[index]), REGS_RIGHTS_UNUSED, 1,
                        edge_core && index == 2, $sformatf("REPAIR_%0d unused 0x%02h", core,
                                                           REGS_RIGHTS_REPAIR_UNUSED[index]));
    end
  endfunction

  // RO registers take their own value inverted, unused offsets all ones, and boot registers the
  // value they hold, so that an accepted write shows only where it must not
  function automatic bit [31:0] regs_rights_data(regs_rights_entry_t entry, bit [31:0] previous);
    case (entry.kind)
      REGS_RIGHTS_RO: return ~previous;
      REGS_RIGHTS_UNUSED: return 32'hFFFF_FFFF;
      REGS_RIGHTS_DUP_CTRL: return REGS_RIGHTS_DUP_HALT;
      REGS_RIGHTS_DUP_STATUS: return REGS_RIGHTS_DUP_CLEAR;
      default: return previous;
    endcase
  endfunction

  function automatic bit [31:0] regs_rights_after(regs_rights_entry_t entry, bit [31:0] previous, bit allowed);
    case (entry.kind)
      REGS_RIGHTS_UNUSED: return 32'h0;
      REGS_RIGHTS_DUP_CTRL: return allowed ? REGS_RIGHTS_DUP_HALT : previous;
      REGS_RIGHTS_DUP_STATUS: return allowed ? 32'h0 : previous;
      default: return previous;
    endcase
  endfunction

  // FW_INFO and FW_ADDR against the model's log, and IRQ_STATUS bit 6 once anything was refused
  task automatic regs_rights_check_log(string what, bit exact = 1);
    bit [31:0] info;
    bit [31:0] logged;
    reg_read(`PG_REG_FW_INFO, info);
    if (model.fw_refusals == 0) begin
      check(!info[31] && info[15:8] == 0, $sformatf("%s: FW_INFO 0x%08h, expected no refusal", what, info));
      return;
    end
    check(info[31] && info[15:8] == 8'(model.fw_refusals),
          $sformatf("%s: FW_INFO 0x%08h, expected VALID and %0d refusals", what, info, model.fw_refusals));
    if (exact) begin
      reg_read(`PG_REG_FW_ADDR, logged);
      check(info[4:0] == 5'(model.fw_last_initiator) && logged == model.fw_last_addr,
            $sformatf("%s: FW_INFO 0x%08h FW_ADDR 0x%08h, expected initiator %0d at 0x%08h", what, info, logged,
                      model.fw_last_initiator, model.fw_last_addr));
    end
    reg_read(`PG_REG_IRQ_STATUS, info);
    check(info[6], $sformatf("%s: IRQ_STATUS 0x%02h, bit 6 clear after a refusal", what, info));
  endtask

  task automatic regs_rights_clear_log();
    reg_write(`PG_REG_FW_INFO, 32'h8000_0000);
    reg_write(`PG_REG_IRQ_STATUS, 32'h60);
    model.fw_refusals = 0;
  endtask

  task automatic regs_rights_host(bit boot_running, string when);
    foreach (regs_rights_list[index]) begin
      regs_rights_entry_t entry;
      bit [31:0] addr;
      bit [31:0] previous;
      bit [31:0] data;
      bit [31:0] value;
      bit [1:0] resp;
      bit allowed;
      string what;
      entry = regs_rights_list[index];
      addr = `PG_ADDR_CSR_BASE + 32'(entry.offset);
      what = $sformatf("host, %s, %s at 0x%04h", when, entry.name, entry.offset);
      reg_read(entry.offset, previous);
      data = regs_rights_data(entry, previous);
      allowed = model.write_allowed(pg_cluster_model::FW_HOST, -1, addr);
      u_host.write32(entry.offset, data, resp);
      check(resp == (allowed ? RESP_OKAY_CODE : RESP_DECERR_CODE),
            $sformatf("%s: write of 0x%08h answered %0d, the model %s it", what, data, resp,
                      allowed ? "accepts" : "refuses"));
      if (allowed) void'(model.cluster_write(-1, 16, addr, data, 4'hF));
      else model.firewall_refuse(16, addr);
      reg_read(entry.offset, value);
      if (!boot_running || entry.steady)
        check(value == regs_rights_after(entry, previous, allowed),
              $sformatf("%s: reads 0x%08h after the write of 0x%08h, expected 0x%08h", what, value, data,
                        regs_rights_after(entry, previous, allowed)));
      if (entry.kind == REGS_RIGHTS_DUP_CTRL) reg_write(entry.offset, 32'h0);
      regs_rights_check_log(what);
    end
  endtask

  task automatic regs_rights_debug(bit boot_running, string when);
    foreach (regs_rights_list[index]) begin
      regs_rights_entry_t entry;
      bit [31:0] addr;
      bit [31:0] previous;
      bit [31:0] data;
      bit [31:0] value;
      int resp;
      bit allowed;
      string what;
      entry = regs_rights_list[index];
      if (!entry.debug) continue;
      addr = `PG_ADDR_CSR_BASE + 32'(entry.offset);
      what = $sformatf("debug module, %s, %s at 0x%04h", when, entry.name, entry.offset);
      reg_read(entry.offset, previous);
      data = regs_rights_data(entry, previous);
      resp = model.debug_mem_write(addr, data);
      allowed = resp == RESP_OKAY;
      if (allowed) dbg_expect_ok(`PG_DBG_OP_MEM_WRITE, addr, data, what);
      else dbg_expect_error(`PG_DBG_OP_MEM_WRITE, addr, data, what);
      reg_read(entry.offset, value);
      if (!boot_running || entry.steady)
        check(value == regs_rights_after(entry, previous, allowed),
              $sformatf("%s: reads 0x%08h after the write of 0x%08h, expected 0x%08h", what, value, data,
                        regs_rights_after(entry, previous, allowed)));
      if (entry.kind == REGS_RIGHTS_DUP_CTRL) reg_write(entry.offset, 32'h0);
      regs_rights_check_log(what);
    end
  endtask

  // a core stores into its own DUP_CTRL, DUP_PAIRS, an unused word of its REPAIR block and ID,
  // every store refused
  function automatic pg_program build_regs_rights(int core);
    pg_program prog;
    prog = new(views[core]);
    prog.init_state();
    prog.load_constant(1, `PG_ADDR_CSR_BASE + repair_reg(core, 0));
    prog.load_constant(2, `PG_ADDR_CSR_BASE);
    prog.load_constant(3, REGS_RIGHTS_DUP_ENABLE | REGS_RIGHTS_DUP_HALT);
    void'(prog.add1(enc_stw(3, 1, `PG_REP_DUP_CTRL)));
    void'(prog.add1(enc_stw(3, 1, `PG_REP_DUP_PAIRS)));
    void'(prog.add1(enc_stw(3, 1, 'h90)));
    void'(prog.add1(enc_stw(3, 2, `PG_REG_ID)));
    prog.finish();
    return prog;
  endfunction

  // one beat of the chain: its register-block offset and its four words
  typedef struct {
    int offset;
    bit [31:0] words[4];
    bit steady;
    string name;
  } regs_rights_beat_t;

  function automatic regs_rights_beat_t regs_rights_beat(int offset, bit [31:0] word0, bit [31:0] word1,
                                                         bit [31:0] word2, bit [31:0] word3, bit steady,
                                                         string name);
    regs_rights_beat_t beat;
    beat.offset = offset;
    beat.words = '{word0, word1, word2, word3};
    beat.steady = steady;
    beat.name = name;
    return beat;
  endfunction

  // the beat with BOOT_TABLE is refused during boot and ends the chain, so the DUP_CTRL beat
  // after it must not arrive
  function automatic void regs_rights_beats(int core, ref regs_rights_beat_t beats[$]);
    beats.delete();
    beats.push_back(regs_rights_beat(repair_reg(core, `PG_REP_DUP_CTRL), REGS_RIGHTS_DUP_HALT, REGS_RIGHTS_DUP_CLEAR,
                                     32'h1111_1111, 32'h2222_2222, 0, "DUP_CTRL to DUP_MISMATCHES"));
    beats.push_back(regs_rights_beat(repair_reg(core, `PG_REP_DUP_RECORD), 32'h3333_3333, 32'h4444_4444,
                                     32'h5555_5555, 32'h6666_6666, 1, "DUP_RECORD to unused 0x8C"));
    beats.push_back(regs_rights_beat(repair_reg(core, `PG_REP_FALLBACK_UNMARKED), 32'h7777_7777, 32'h8888_8888,
                                     32'h9999_9999, 32'hAAAA_AAAA, 1, "FALLBACK_UNMARKED to SELFTEST_CYCLES"));
    beats.push_back(regs_rights_beat(repair_reg(core, 'h90), 32'hBBBB_BBBB, 32'hCCCC_CCCC, 32'hDDDD_DDDD,
                                     32'hEEEE_EEEE, 1, "REPAIR unused 0x90"));
    beats.push_back(regs_rights_beat(`PG_REG_ID, ~`PG_ID_VALUE, 32'hFFFF_FFFF, 32'h0, 32'hFFFF_FFFF, 0,
                                     "ID, CONFIG, CTRL, STATUS"));
    beats.push_back(regs_rights_beat('h060, 32'h0F0F_0F0F, 32'hF0F0_F0F0, 32'h0F0F_0F0F, 32'hF0F0_F0F0, 1,
                                     "unused 0x060"));
    beats.push_back(regs_rights_beat(xfer_reg(core, 'h10), 32'h1234_5678, 32'h9ABC_DEF0, 32'h1234_5678,
                                     32'h9ABC_DEF0, 1, "XFER unused 0x10"));
    beats.push_back(regs_rights_beat(`PG_REG_IRQ_STATUS, 32'h0, 32'h0, 32'h4444_0000, 32'hF, 0,
                                     "IRQ_STATUS to NUM_TASKS"));
    beats.push_back(regs_rights_beat(repair_reg(core, `PG_REP_DUP_CTRL), REGS_RIGHTS_DUP_ENABLE, 32'h0, 32'h0, 32'h0,
                                     0, "DUP_CTRL again"));
  endfunction

  // reads of the words that a beat may not change, zero for unused offsets
  task automatic regs_rights_read_beat(regs_rights_beat_t beat, output bit [31:0] words[4]);
    for (int word = 0; word < 4; word++) reg_read(beat.offset + 4 * word, words[word]);
  endtask

  task automatic test_regs_rights();
    bit ok;
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] expected;
    int last;
    int refused_beat;
    int debug_words;
    longint unsigned start;
    regs_rights_beat_t beats[$];
    bit [31:0] beats_before[$][4];
    bit [31:0] config_before;
    bit [31:0] dtcm_window;
    last = NUM_CORES - 1;
    watchdog_limit = 3_000_000;
    regs_rights_build();
    debug_words = 0;
    foreach (regs_rights_list[index]) if (regs_rights_list[index].debug) debug_words++;
    note($sformatf("%0d register words, %0d of them also from the debug module", regs_rights_list.size(), debug_words));

    // no boot has run and every core is halted
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    regs_rights_host(1'b0, "no boot, cores halted");
    dbg_open(ok);
    if (ok) regs_rights_debug(1'b0, "no boot, cores halted");
    regs_rights_clear_log();

    // a boot held long by slow memory, with a chain on the last core started just before it
    setup_environment();
    u_mem.clear_memory();
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_regs_rights(core));
      images[core].req[3] = 1'b1;
      fill_data(images[core], REGS_RIGHTS_DATA_WORDS, 32'(core + 1));
    end
    install_tasks(TABLE_ADDR);
    reset_cluster();
    model.firewall_reset();
    model.debug_reset();
    configure_repair();
    reg_write(`PG_REG_BARRIER_LIMIT, 32'h0100_0000);
    reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);

    // descriptors and sources in the last core's data TCM, the first move from external memory
    dtcm_window = `PG_ADDR_DTCM_BASE + (32'(last) << `PG_WINDOW_SHIFT);
    regs_rights_beats(last, beats);
    for (int word = 0; word < 4; word++)
      ext_write32(REGS_RIGHTS_SLOW_SOURCE + 32'(4 * word), 32'hC0DE_0000 + 32'(word));
    for (int index = 0; index <= beats.size(); index++) begin
      bit [31:0] descriptor[4];
      bit [1:0] resp;
      if (index == 0) descriptor = '{REGS_RIGHTS_SLOW_SOURCE, dtcm_window + REGS_RIGHTS_MOVE_OFFSET, 32'd16, 32'h0};
      else
        descriptor = '{dtcm_window + 32'(REGS_RIGHTS_SOURCE_OFFSET + 16 * (index - 1)),
                       `PG_ADDR_CSR_BASE + 32'(beats[index-1].offset), 32'd16, 32'h0};
      if (index < beats.size()) descriptor[3] = dtcm_window + 32'(REGS_RIGHTS_DESC_OFFSET + 16 * (index + 1));
      for (int word = 0; word < 4; word++) begin
        int offset;
        offset = REGS_RIGHTS_DESC_OFFSET + 16 * index + 4 * word;
        window_write(dtcm_window + 32'(offset), descriptor[word], 4'hF, resp);
        check(resp == RESP_OKAY_CODE, $sformatf("descriptor word at 0x%04h answered %0d", offset, resp));
        model.dtcm_write32(last, offset, descriptor[word]);
        if (index > 0) begin
          offset = REGS_RIGHTS_SOURCE_OFFSET + 16 * (index - 1) + 4 * word;
          window_write(dtcm_window + 32'(offset), beats[index-1].words[word], 4'hF, resp);
          check(resp == RESP_OKAY_CODE, $sformatf("source word at 0x%04h answered %0d", offset, resp));
          model.dtcm_write32(last, offset, beats[index-1].words[word]);
        end
      end
    end
    foreach (beats[index]) begin
      bit [31:0] words[4];
      regs_rights_read_beat(beats[index], words);
      beats_before.push_back(words);
    end
    reg_read(`PG_REG_CONFIG, config_before);
    reg_write(xfer_reg(last, `PG_XFER_DESC), dtcm_window + REGS_RIGHTS_DESC_OFFSET);

    // boot starts a few cycles after the chain, whose first register beat waits for the slow
    // read of the first move. Host reads can wait behind the coordinator's reads of the task
    // table, so that order comes from the latency and is not read back.
    u_mem.set_latency(REGS_RIGHTS_LATENCY, REGS_RIGHTS_LATENCY);
    reg_write(xfer_reg(last, `PG_XFER_CTRL), 32'h1);
    reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table(TABLE_ADDR);
    model.fw_boot_running = 1'b1;
    reg_read(`PG_REG_STATUS, status);
    check(status[0], $sformatf("STATUS 0x%08h right after CTRL.FETCH, expected BUSY", status));

    // the chain's beats against the model, up to the first one refused
    refused_beat = -1;
    foreach (beats[index]) begin
      bit [15:0] strobes[$];
      bit [31:0] addr;
      strobes = '{16'hFFFF};
      addr = `PG_ADDR_CSR_BASE + 32'(beats[index].offset);
      if (!model.write_burst_allowed(pg_cluster_model::FW_HOST, -1, addr, strobes)) begin
        refused_beat = index;
        model.firewall_refuse(8 + last, addr);
        break;
      end
      for (int word = 0; word < 4; word++)
        void'(model.cluster_write(-1, 16, addr + 32'(4 * word), beats[index].words[word], 4'hF));
    end
    for (int word = 0; word < 4; word++)
      model.dtcm_write32(last, REGS_RIGHTS_MOVE_OFFSET + 4 * word, 32'hC0DE_0000 + 32'(word));

    start = pg_tb_pkg::cycle;
    value = 32'h1;
    while (value[`PG_XFER_STATUS_BUSY] && pg_tb_pkg::cycle - start < 4 * REGS_RIGHTS_LATENCY) begin
      repeat (16) @(posedge clk);
      reg_read(xfer_reg(last, `PG_XFER_STATUS), value);
    end
    reg_read(`PG_REG_STATUS, status);
    check(status[0], $sformatf("boot ended (STATUS 0x%08h) before the chain, which was meant to run during boot",
                               status));
    if (refused_beat < 0) begin
      check(value[3:0] == 4'b0010, $sformatf("XFER_%0d STATUS 0x%02h, the model accepts every beat", last, value));
    end else begin
      bit [31:0] err_addr;
      reg_read(xfer_reg(last, `PG_XFER_ERR_ADDR), err_addr);
      check(value[2:0] == 3'b100 && value[5:4] == RESP_DECERR_CODE &&
            err_addr == `PG_ADDR_CSR_BASE + 32'(beats[refused_beat].offset),
            $sformatf("XFER_%0d STATUS 0x%02h ERR_ADDR 0x%08h, the model refuses beat %0d (%s) at 0x%08h", last, value,
                      err_addr, refused_beat, beats[refused_beat].name,
                      `PG_ADDR_CSR_BASE + 32'(beats[refused_beat].offset)));
    end
    regs_rights_check_log("after the chain");

    // what the accepted beats left: DUP_CTRL from the first beat, nothing else
    reg_read(repair_reg(last, `PG_REP_DUP_CTRL), value);
    if (refused_beat == 0) expected = 32'h0;
    else if (refused_beat < 0) expected = REGS_RIGHTS_DUP_ENABLE;
    else expected = REGS_RIGHTS_DUP_HALT;
    check(value == expected, $sformatf("REPAIR_%0d DUP_CTRL 0x%0h after the chain, expected 0x%0h", last, value,
                                       expected));
    reg_read(repair_reg(last, `PG_REP_DUP_STATUS), value);
    check(value == 32'h0, $sformatf("REPAIR_%0d DUP_STATUS 0x%0h after the chain", last, value));
    foreach (beats[index]) begin
      bit [31:0] words[4];
      if (!beats[index].steady) continue;
      regs_rights_read_beat(beats[index], words);
      for (int word = 0; word < 4; word++)
        check(words[word] == beats_before[index][word],
              $sformatf("0x%04h (%s) reads 0x%08h after the chain, 0x%08h before", beats[index].offset + 4 * word,
                        beats[index].name, words[word], beats_before[index][word]));
    end
    reg_read(`PG_REG_ID, value);
    check(value == `PG_ID_VALUE, $sformatf("ID 0x%08h after the chain", value));
    reg_read(`PG_REG_CONFIG, value);
    check(value == config_before, $sformatf("CONFIG 0x%08h after the chain, 0x%08h before", value, config_before));
    reg_read(`PG_REG_BOOT_TABLE, value);
    check(value == TABLE_ADDR, $sformatf("BOOT_TABLE 0x%08h after the chain, expected 0x%08h", value, TABLE_ADDR));
    reg_write(repair_reg(last, `PG_REP_DUP_CTRL), 32'h0);

    // the host and the debug module while the boot still runs
    regs_rights_clear_log();
    regs_rights_host(1'b1, "during boot");
    regs_rights_debug(1'b1, "during boot");
    reg_read(`PG_REG_STATUS, status);
    check(status[0], $sformatf("boot ended (STATUS 0x%08h) during the writes, which were meant for a running boot",
                               status));
    u_mem.set_latency(2, 2);
    wait_boot_done(ok, 1_000_000);
    if (!ok) return;
    model.fw_boot_running = 1'b0;

    // the cores' stores, each refused as a bus error, with the host's and debug module's refusals
    // still counted in FW_INFO
    run_model();
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    regs_rights_check_log("after the cores' stores", 1'b0);
    reg_read(`PG_REG_FW_INFO, value);
    check(value[4:0] < 5'(NUM_CORES), $sformatf("FW_INFO 0x%08h: the last refusal is not a load-store port", value));
    for (int core = 0; core < NUM_CORES; core++) begin
      check(model.bus_error_count[core] == 4,
            $sformatf("model: core %0d has %0d bus errors, expected its four stores refused", core,
                      model.bus_error_count[core]));
      reg_read(core_reg(core, `PG_CORE_ECC_STATUS), value);
      check(value[1], $sformatf("core %0d ECC_STATUS 0x%0h: refused stores raised no bus error", core, value));
      reg_read(repair_reg(core, `PG_REP_DUP_CTRL), value);
      check(value == 32'h0, $sformatf("REPAIR_%0d DUP_CTRL 0x%0h after the core's refused store", core, value));
    end
    compare_all();
  endtask
