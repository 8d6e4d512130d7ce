  // test state
  string              test_name = "";
  int unsigned        test_seed = 1;
  pg_cluster_model    model;
  pg_scoreboard       scoreboard;
  pg_core_view        views[NUM_CORES];
  pg_task_image       images[$];
  bit                 check_legality = 1;
  bit [31:0]          window_base = 32'h0;
  longint unsigned    release_cycle = 0;

  // per-test exclusions from the comparison
  bit [63:0]          skip_regs[NUM_CORES];
  bit [7:0]           skip_preds[NUM_CORES];
  bit [3:0]           skip_accs[NUM_CORES];
  bit                 skip_dtcm_word[NUM_CORES][int];
  bit                 skip_ext_line[bit [27:0]];
  bit                 compare_counts = 1;
  bit                 failed_cores[NUM_CORES];
  bit                 stopped_cores[NUM_CORES];

  localparam int BOOT_STRAP = 0;
  localparam int BOOT_FETCH = 1;
  localparam int BOOT_REGISTERS = 2;

  localparam bit [1:0] RESP_OKAY_CODE = 2'b00;
  localparam bit [1:0] RESP_SLVERR_CODE = 2'b10;
  localparam bit [1:0] RESP_DECERR_CODE = 2'b11;

  function automatic void setup_environment();
    model = new(NUM_CORES, NUM_UNITS, NUM_REGS, UNIT_OPS_WIDE);
    scoreboard = new(NUM_CORES, NUM_REGS);
    for (int core = 0; core < NUM_CORES; core++) begin
      views[core] = new(core, NUM_UNITS, NUM_REGS, UNIT_OPS_WIDE, NUM_CORES);
      skip_regs[core] = '0;
      skip_preds[core] = '0;
      skip_accs[core] = '0;
      skip_dtcm_word[core].delete();
      failed_cores[core] = 1'b0;
      stopped_cores[core] = 1'b0;
    end
    skip_ext_line.delete();
    compare_counts = 1;
    check_legality = 1;
    images.delete();
  endfunction

  task automatic finish_test();
    if (finished) return;
    finished = 1;
    if (checks_passed + checks_failed == 0) fail("no check ran");
    $display("test %s on %0d cores, %0d units, %0d registers: done at cycle %0d", test_name, NUM_CORES,
             NUM_UNITS, NUM_REGS, pg_tb_pkg::cycle);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1);
    $finish;
  endtask

  // external memory, written into the memory model and the reference model alike
  function automatic void ext_write32(bit [31:0] addr, bit [31:0] data);
    u_mem.write32(addr, data);
    model.ext_write32(addr, data);
  endfunction

  function automatic bit [31:0] task_word(int task_index, int word);
    pg_task_image image;
    image = images[task_index];
    case (word)
      0: return PROG_AREA + PROG_STRIDE * task_index;
      1: return 32'(image.bundles.size());
      2: return DATA_AREA + DATA_STRIDE * task_index;
      3: return 32'(4 * image.data.size());
      4: return 32'(image.data_dst);
      5: return 32'(image.entry);
      6: return 32'(image.req);
      default: return 32'h0;
    endcase
  endfunction

  // images and the task table into external memory
  function automatic void install_tasks(bit [31:0] table_addr);
    ext_write32(table_addr, 32'(images.size()));
    for (int word = 1; word < 4; word++) ext_write32(table_addr + 32'(4 * word), 32'h0);
    foreach (images[task_index]) begin
      bit [31:0] prog_addr;
      bit [31:0] data_addr;
      images[task_index].pad_data();
      prog_addr = task_word(task_index, 0);
      data_addr = task_word(task_index, 2);
      for (int word = 0; word < 8; word++)
        ext_write32(table_addr + 32'(16 + 32 * task_index + 4 * word), task_word(task_index, word));
      foreach (images[task_index].bundles[index]) begin
        bundle_t bundle;
        bundle = images[task_index].bundles[index];
        if (check_legality) begin
          string reason;
          reason = model.check_bundle(images[task_index].core, bundle);
          if (reason != "")
            fail($sformatf("test program of task %0d, bundle %0d is illegal (%s): %s", task_index, index, reason,
                           disasm_bundle(bundle, NUM_UNITS)));
        end
        for (int slot = 0; slot < 8; slot++)
          ext_write32(prog_addr + 32'(32 * index + 4 * slot), (slot < NUM_UNITS) ? bundle[32*slot+:32] : 32'h0);
      end
      foreach (images[task_index].data[index])
        ext_write32(data_addr + 32'(4 * index), images[task_index].data[index]);
    end
  endfunction

  // main reset; everything observed before it is dropped
  task automatic reset_cluster(int cycles = 8);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = pg_tb_pkg::cycle + 1;
    window_base = 32'h0;
    clear_observed();
    u_mem.clear_log();
    check_outputs_known();
  endtask

  // every control output of the cluster is known once reset has been applied
  function automatic void check_outputs_known();
    check(!$isunknown({axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, axi_awvalid, axi_wvalid,
                       axi_bready, axi_arvalid, axi_rready, irq_host}),
          $sformatf("control outputs unknown after reset: axil %b%b%b%b%b axi %b%b%b%b%b irq_host %b", axil_awready,
                    axil_wready, axil_bvalid, axil_arready, axil_rvalid, axi_awvalid, axi_wvalid, axi_bready,
                    axi_arvalid, axi_rready, irq_host));
  endfunction

  // host accesses that must succeed
  task automatic reg_read(bit [31:0] offset, output bit [31:0] data);
    bit [1:0] resp;
    u_host.read32(offset, data, resp);
    check(resp == RESP_OKAY_CODE, $sformatf("host read of register 0x%04h answered %0d", offset, resp));
  endtask

  task automatic reg_write(bit [31:0] offset, bit [31:0] data);
    bit [1:0] resp;
    u_host.write32(offset, data, resp);
    check(resp == RESP_OKAY_CODE, $sformatf("host write of register 0x%04h answered %0d", offset, resp));
  endtask

  function automatic bit [31:0] core_reg(int core, int offset);
    return `PG_REG_CORE_BASE + `PG_REG_CORE_STRIDE * core + offset;
  endfunction

  function automatic bit [31:0] xfer_reg(int core, int offset);
    return `PG_REG_XFER_BASE + `PG_REG_XFER_STRIDE * core + offset;
  endfunction

  // cluster map through the host window
  task automatic set_window(bit [31:0] addr);
    if (window_base != {addr[31:16], 16'h0}) begin
      reg_write(`PG_REG_WIN_BASE, {addr[31:16], 16'h0});
      window_base = {addr[31:16], 16'h0};
    end
  endtask

  task automatic window_read(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
    set_window(addr);
    u_host.read32(`PG_HOST_WIN_BASE + {16'h0, addr[15:0]}, data, resp);
  endtask

  task automatic window_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    set_window(addr);
    u_host.write32_strobe(`PG_HOST_WIN_BASE + {16'h0, addr[15:0]}, data, strb, resp);
  endtask

  // boot the cluster and the model from the same images
  task automatic boot_cluster(int method);
    install_tasks(TABLE_ADDR);
    case (method)
      BOOT_STRAP: begin
        refuse_strap_with_faults();
        boot_auto <= 1'b1;
        boot_table_addr <= TABLE_ADDR;
        reset_cluster();
        model.boot_from_table(TABLE_ADDR);
      end
      BOOT_FETCH: begin
        boot_auto <= 1'b0;
        boot_table_addr <= 32'h0;
        reset_cluster();
        configure_repair();
        reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
        reg_write(`PG_REG_CTRL, 32'h2);
        model.boot_from_table(TABLE_ADDR);
      end
      default: begin
        boot_auto <= 1'b0;
        boot_table_addr <= 32'h0;
        reset_cluster();
        configure_repair();
        foreach (images[task_index]) begin
          for (int word = 0; word < 8; word++)
            reg_write(`PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * task_index + 4 * word, task_word(task_index, word));
          model.set_task(task_index, task_word(task_index, 0), task_word(task_index, 1), task_word(task_index, 2),
                         task_word(task_index, 3), task_word(task_index, 4), task_word(task_index, 5),
                         task_word(task_index, 6));
        end
        reg_write(`PG_REG_NUM_TASKS, 32'(images.size()));
        reg_write(`PG_REG_CTRL, 32'h1);
        model.boot_from_registers(images.size());
      end
    endcase
  endtask

  // polls STATUS until any bit of the mask is set
  task automatic wait_status(bit [31:0] mask, int max_cycles, string what, output bit ok, output bit [31:0] status);
    longint unsigned start;
    start = pg_tb_pkg::cycle;
    ok = 0;
    status = '0;
    while (pg_tb_pkg::cycle - start < max_cycles) begin
      reg_read(`PG_REG_STATUS, status);
      if ((status & mask) != 0) begin
        ok = 1;
        break;
      end
      repeat (32) @(posedge clk);
    end
    check(ok, $sformatf("%s: not seen within %0d cycles, STATUS 0x%08h", what, max_cycles, status));
  endtask

  task automatic wait_boot_done(output bit ok, input int max_cycles = 300000);
    bit [31:0] status;
    wait_status(32'h6, max_cycles, "boot done or error", ok, status);
    if (ok) begin
      check(status[1] && !status[2], $sformatf("boot ended with STATUS 0x%08h, expected DONE without ERROR",
                                               status));
      ok = status[1] && !status[2];
    end
  endtask

  function automatic bit [7:0] expected_tasks_ended();
    bit [7:0] mask;
    mask = '0;
    for (int task_index = 0; task_index < NUM_CORES; task_index++) mask[task_index] = model.task_ended[task_index];
    return mask;
  endfunction

  task automatic wait_tasks_ended(bit [7:0] mask, output bit ok, input int max_cycles = 200000);
    longint unsigned start;
    bit [31:0] status;
    start = pg_tb_pkg::cycle;
    ok = 0;
    while (pg_tb_pkg::cycle - start < max_cycles) begin
      reg_read(`PG_REG_STATUS, status);
      if ((status[15:8] & mask) == mask) begin
        ok = 1;
        break;
      end
      repeat (32) @(posedge clk);
    end
    check(ok, $sformatf("tasks 0x%02h not all ended within %0d cycles, STATUS 0x%08h", mask, max_cycles, status));
  endtask

  // model run; a test program that does not halt in the model is a test bug
  function automatic void run_model(int max_bundles = 200000);
    int executed;
    executed = model.run(max_bundles);
    if (model.any_running()) fail($sformatf("model still running after %0d bundles", executed));
    for (int core = 0; core < NUM_CORES; core++)
      if (model.inexact[core]) fail($sformatf("core %0d: model results are not exact, the test must not compare them", core));
  endfunction

  // boot, wait for every task to end and run the model; returns 0 when the cluster did not get there
  task automatic boot_and_run(int method, output bit ok, input int max_cycles = 300000);
    bit [7:0] mask;
    boot_cluster(method);
    run_model();
    wait_boot_done(ok, max_cycles);
    if (!ok) return;
    mask = expected_tasks_ended();
    check(mask != 0, "model ended no task");
    wait_tasks_ended(mask, ok, max_cycles);
  endtask

  // backdoor into the data TCM
  task automatic backdoor_read(int core, int offset, output logic [38:0] word);
    word = backdoor_get(core, (offset >> 2) & 3, (offset >> 4) & 'hFFF);
  endtask

  task automatic backdoor_write(int core, int offset, bit [38:0] word);
    backdoor_put(core, (offset >> 2) & 3, (offset >> 4) & 'hFFF, word);
  endtask

  // comparisons with the model
  function automatic void load_exclusions();
    for (int core = 0; core < NUM_CORES; core++) begin
      scoreboard.skip_regs[core] = skip_regs[core];
      scoreboard.skip_preds[core] = skip_preds[core];
      scoreboard.skip_accs[core] = skip_accs[core];
    end
    scoreboard.skip_ext_line = skip_ext_line;
  endfunction

  function automatic void compare_destinations();
    load_exclusions();
    scoreboard.compare_destinations(model);
  endfunction

  function automatic void compare_axi_writes();
    scoreboard.compare_axi_writes(model, u_mem.write_log);
  endfunction

  function automatic void compare_ext_memory();
    load_exclusions();
    scoreboard.compare_ext_memory(model, u_mem.lines);
  endfunction

  // the whole data TCM below the defect record, by backdoor
  task automatic compare_dtcm(int core);
    int wrong;
    wrong = 0;
    for (int bank = 0; bank < `PG_DTCM_BANKS; bank++) begin
      for (int index = 0; index < `PG_DTCM_BANK_DEPTH; index++) begin
        int offset;
        logic [38:0] word;
        offset = 16 * index + 4 * bank;
        if (offset >= `PG_DEFECT_BASE) continue;
        if (skip_dtcm_word[core].exists(offset)) continue;
        word = backdoor_get(core, bank, index);
        if ($isunknown(word)) begin
          if (wrong < 8) fail($sformatf("core %0d data TCM 0x%04h holds unknown bits", core, offset));
          wrong++;
        end else if (word[38:32] != hsiao_check(word[31:0])) begin
          if (wrong < 8)
            fail($sformatf("core %0d data TCM 0x%04h: check bits 0x%02h, data 0x%08h encodes to 0x%02h", core, offset,
                           word[38:32], word[31:0], hsiao_check(word[31:0])));
          wrong++;
        end else if (word[31:0] !== model.dtcm_read32(core, offset)) begin
          if (wrong < 8)
            fail($sformatf("core %0d data TCM 0x%04h holds 0x%08h, model 0x%08h", core, offset, word[31:0],
                           model.dtcm_read32(core, offset)));
          wrong++;
        end
      end
    end
    check(wrong == 0, $sformatf("core %0d data TCM: %0d words differ from the model", core, wrong));
  endtask

  // state, exception and count registers of every core and the cluster status
  task automatic compare_core_registers();
    bit [31:0] value;
    bit [31:0] status;
    reg_read(`PG_REG_STATUS, status);
    check(status[15:8] == expected_tasks_ended(), $sformatf("STATUS.TASKS_ENDED 0x%02h, model 0x%02h", status[15:8],
                                                          expected_tasks_ended()));
    for (int core = 0; core < NUM_CORES; core++) begin
      int task_index;
      task_index = model.core_task[core];
      reg_read(core_reg(core, `PG_CORE_STATE), value);
      if (stopped_cores[core]) begin
        check(value[4] == 1'b0, $sformatf("core %0d STATE 0x%02h, expected not running", core, value));
      end else if (failed_cores[core]) begin
        check(value[5] == 1'b1 && value[4] == 1'b0,
              $sformatf("core %0d STATE 0x%02h, expected a failed core halted", core, value));
      end else if (task_index >= 0 && model.task_released[task_index]) begin
        check(value[5] == model.halted[core] && value[4] == 1'b0,
              $sformatf("core %0d STATE 0x%02h, model halted %0d", core, value, model.halted[core]));
      end else if (task_index < 0) begin
        check(value[3:0] == `PG_ST_IDLE && value[5] == 1'b1,
              $sformatf("core %0d without a task: STATE 0x%02h, expected idle and halted", core, value));
      end else begin
        check(value[5] == 1'b1 && value[4] == 1'b0,
              $sformatf("core %0d whose load failed: STATE 0x%02h, expected halted", core, value));
      end
      reg_read(core_reg(core, `PG_CORE_EPC), value);
      check(value[9:0] == 10'(model.epc[core]), $sformatf("core %0d EPC %0d, model %0d", core, value, model.epc[core]));
      reg_read(core_reg(core, `PG_CORE_CAUSE), value);
      check(value[3:0] == 4'(model.cause[core]), $sformatf("core %0d CAUSE %0d, model %0d", core, value,
                                                         model.cause[core]));
      if (compare_counts) begin
        reg_read(core_reg(core, `PG_CORE_BUNDLES), value);
        check(value == 32'(model.bundles_executed[core]),
              $sformatf("core %0d BUNDLES %0d, model executed %0d", core, value, model.bundles_executed[core]));
`ifndef PG_GATE_LEVEL
        check(observed_issues[core] == model.bundles_executed[core],
              $sformatf("core %0d: issue_valid seen %0d times, model executed %0d bundles", core,
                        observed_issues[core], model.bundles_executed[core]));
`endif
      end
    end
  endtask

  // a gate-level run has no retire monitor, so its register writes are not compared one by one
  task automatic compare_all();
`ifndef PG_GATE_LEVEL
    compare_destinations();
`endif
    compare_axi_writes();
    compare_ext_memory();
    for (int core = 0; core < NUM_CORES; core++) compare_dtcm(core);
    compare_core_registers();
    check_router_counters();
  endtask

  // one task per core, each image built by the test
  function automatic void one_task_per_core();
    images.delete();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_task_image image;
      image = new(core);
      images.push_back(image);
    end
  endfunction

  // data image of known, mixed values
  function automatic void fill_data(pg_task_image image, int words, int unsigned salt);
    pg_rng rng;
    rng = new(salt);
    image.data.delete();
    for (int index = 0; index < words; index++) begin
      case (index % 8)
        0: image.data.push_back(32'h8000_0000 | index);
        1: image.data.push_back(32'h7FFF_FFF0 + index);
        2: image.data.push_back(32'hFFFF_FF80 | index);
        3: image.data.push_back(32'h0000_0080 + index);
        default: image.data.push_back(rng.next());
      endcase
    end
  endfunction
