  localparam int CONTENTION_CALIBRATION_LOADS = 12;
  localparam int CONTENTION_DELAY = 400;
  localparam int CONTENTION_PASSES = 100;
  localparam int CONTENTION_LOADS_PER_PASS = 6;
  localparam bit [31:0] CONTENTION_SAMPLES = 32'h4000;
  localparam int CONTENTION_SAMPLE_REG = 14;
  // slices on the request and the response path of the crossbar, two cycles each way
  localparam int CONTENTION_SLICES = 4;
  localparam longint unsigned CONTENTION_ACCESS_LIMIT = 5000;
  localparam int CONTENTION_DEBUG_SOURCE = 7;
  localparam int CONTENTION_DEBUG_PORT = 2 * NUM_CORES + 1;

  typedef struct {
    bit [31:0] offset;
    bit write;
    bit [31:0] data;
    bit [1:0] resp;
    longint unsigned issued;
    longint unsigned answered;
  } contention_access_t;

  contention_access_t contention_host[$];
  contention_access_t contention_writes[bit [31:0]][$];
  bit [31:0] contention_debug_data[$];
  bit [31:0] contention_debug_results[$];
  bit contention_stop;

  // core 0 reads ID alone first while the other cores wait, then every core loads five
  // registers the host never writes and WIN_BASE, which it does, and stores into IRQ_ENABLE,
  // which the firewall refuses. Each WIN_BASE value is kept in the data TCM.
  function automatic pg_program build_regs_contention(int core);
    pg_program prog;
    prog = new(views[core]);
    prog.init_state();
    prog.load_constant(1, `PG_ADDR_CSR_BASE);
    prog.load_constant(2, `PG_ADDR_CSR_BASE + `PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * core);
    prog.load_constant(3, CONTENTION_SAMPLES);

    // calibration window
    if (core == 0) begin
      void'(prog.add1(enc_loop(0, CONTENTION_CALIBRATION_LOADS, 3)));
      prog.nops(2);
      void'(prog.add1(enc_ldw(10, 1, `PG_REG_ID)));
    end else begin
      void'(prog.add1(enc_loop(0, CONTENTION_DELAY, 3)));
      prog.nops(3);
    end

    // loads and refused stores of the register block
    void'(prog.add1(enc_loop(0, CONTENTION_PASSES, 8)));
    prog.nops(2);
    void'(prog.add2(enc_ldw(10, 1, `PG_REG_ID), enc_ldw(11, 1, `PG_REG_CONFIG)));
    void'(prog.add1(enc_ldw(12, 1, `PG_REG_UNIT_OPS + 4 * core)));
    void'(prog.add2(enc_ldw(13, 2, 0), enc_ldw(15, 2, 4 * `PG_TASK_ENTRY)));
    void'(prog.add1(enc_ldw(CONTENTION_SAMPLE_REG, 1, `PG_REG_WIN_BASE)));
    void'(prog.add1(enc_stw(10, 1, `PG_REG_IRQ_ENABLE)));
    void'(prog.add2(enc_stw(CONTENTION_SAMPLE_REG, 3, 0), enc_addi(3, 3, 4)));
    prog.finish();
    return prog;
  endfunction

  // registers the host writes during the stream, with their reset values and read masks
  function automatic bit [31:0] contention_write_offset(int index);
    if (index % 2 == 0) return `PG_REG_WIN_BASE;
    if ((index / 2) % 2 == 0) return `PG_REG_BARRIER_LIMIT;
    return `PG_REG_IRQ_ROUTE + 4 * (1 + (index / 4) % 6);
  endfunction

  function automatic bit [31:0] contention_write_data(int index);
    if (index % 2 == 0) return {16'(index / 2 + 1), 16'h0};
    if ((index / 2) % 2 == 0) return 32'h0002_0000 + 32'(index);
    return 32'(index * 'h35) & 32'hF7;
  endfunction

  function automatic bit [31:0] contention_reset_value(bit [31:0] offset);
    return (offset == `PG_REG_BARRIER_LIMIT) ? 32'h0002_0000 : 32'h0;
  endfunction

  function automatic bit [31:0] contention_read_mask(bit [31:0] offset);
    if (offset == `PG_REG_WIN_BASE) return 32'hFFFF_0000;
    if (offset == `PG_REG_BARRIER_LIMIT) return 32'hFFFF_FFFF;
    return 32'hFF;
  endfunction

  // written by the host, or by the debug module for IRQ_ROUTE_7
  function automatic bit contention_host_written(bit [31:0] offset);
    return offset == `PG_REG_WIN_BASE || offset == `PG_REG_BARRIER_LIMIT ||
           (offset >= `PG_REG_IRQ_ROUTE + 4 && offset <= `PG_REG_IRQ_ROUTE + 4 * CONTENTION_DEBUG_SOURCE);
  endfunction

  // the host's read rotation: registers that no one writes during the stream, and the written ones
  function automatic void contention_read_list(ref bit [31:0] offsets[$]);
    offsets.delete();
    offsets.push_back(`PG_REG_ID);
    offsets.push_back(`PG_REG_WIN_BASE);
    offsets.push_back(`PG_REG_CONFIG);
    offsets.push_back(`PG_REG_BOOT_TABLE);
    offsets.push_back(`PG_REG_WIN_BASE);
    offsets.push_back(`PG_REG_NUM_TASKS);
    offsets.push_back(`PG_REG_BARRIER_LIMIT);
    for (int core = 0; core < 8; core++) offsets.push_back(`PG_REG_UNIT_OPS + 4 * core);
    offsets.push_back(`PG_REG_WIN_BASE);
    for (int task_index = 0; task_index < NUM_CORES; task_index++) begin
      for (int word = 0; word < 8; word += 3)
        offsets.push_back(`PG_REG_TASK_BASE + `PG_REG_TASK_STRIDE * task_index + 4 * word);
      offsets.push_back(`PG_REG_REMAP_BASE + 4 * task_index);
      offsets.push_back(core_reg(task_index, `PG_CORE_ENTRY));
      offsets.push_back(core_reg(task_index, `PG_CORE_VBASE));
    end
    for (int source = 1; source <= CONTENTION_DEBUG_SOURCE; source++) offsets.push_back(`PG_REG_IRQ_ROUTE + 4 * source);
  endfunction

  // a read of a register that the host or the debug module writes must return the value of the
  // last write answered before the read was presented, or of a later one presented no later than
  // the read's answer
  function automatic bit contention_value_possible(bit [31:0] offset, bit [31:0] seen, longint unsigned issued,
                                                   longint unsigned answered, output string allowed);
    contention_access_t history[$];
    bit [31:0] mask;
    int first;
    int last;
    mask = contention_read_mask(offset);
    if (contention_writes.exists(offset)) history = contention_writes[offset];
    first = -1;
    last = -1;
    foreach (history[index]) begin
      if (history[index].answered < issued) first = index;
      if (history[index].issued <= answered) last = index;
    end
    allowed = "";
    for (int index = first; index <= last; index++) begin
      bit [31:0] value;
      value = (index < 0) ? contention_reset_value(offset) : history[index].data;
      allowed = {allowed, $sformatf(" 0x%08h", value & mask)};
      if ((seen & mask) == (value & mask)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic contention_reader(longint unsigned limit);
    bit [31:0] offsets[$];
    int index;
    contention_read_list(offsets);
    index = 0;
    while (!contention_stop) begin
      contention_access_t access;
      access.offset = offsets[index % offsets.size()];
      access.write = 1'b0;
      u_host.direct_read(access.offset, limit, access.data, access.resp, access.issued, access.answered);
      contention_host.push_back(access);
      if (access.resp != RESP_OKAY_CODE) begin
        fail($sformatf("host read of 0x%04h answered %0d after %0d cycles", access.offset, access.resp,
                       access.answered - access.issued));
        contention_stop = 1'b1;
      end
      index++;
    end
  endtask

  task automatic contention_writer(longint unsigned limit);
    int index;
    index = 0;
    while (!contention_stop) begin
      contention_access_t access;
      access.offset = contention_write_offset(index);
      access.write = 1'b1;
      access.data = contention_write_data(index);
      u_host.direct_write(access.offset, access.data, 4'hF, limit, access.resp, access.issued, access.answered);
      contention_host.push_back(access);
      contention_writes[access.offset].push_back(access);
      if (access.resp != RESP_OKAY_CODE) begin
        fail($sformatf("host write of 0x%04h answered %0d after %0d cycles", access.offset, access.resp,
                       access.answered - access.issued));
        contention_stop = 1'b1;
      end
      index++;
    end
  endtask

  // the debug module writes IRQ_ROUTE_7 and reads ID and WIN_BASE through the crossbar
  task automatic contention_debugger();
    int index;
    index = 0;
    while (!contention_stop) begin
      bit [31:0] result;
      bit [31:0] data;
      case (index % 3)
        0: begin
          data = 32'(index * 'h2B + 'h10) & 32'hF7;
          contention_debug_data.push_back(data);
          dbg_mem_write(`PG_ADDR_CSR_BASE + `PG_REG_IRQ_ROUTE + 4 * CONTENTION_DEBUG_SOURCE, data,
                        "debug write of IRQ_ROUTE_7 under contention");
        end
        1: dbg_mem_read(`PG_ADDR_CSR_BASE + `PG_REG_ID, "debug read of ID under contention");
        default: begin
          dbg_expect(`PG_DBG_OP_MEM_READ, `PG_ADDR_CSR_BASE + `PG_REG_WIN_BASE, 32'h0, `PG_DBG_OK,
                     "debug read of WIN_BASE under contention", result);
          contention_debug_results.push_back(result);
        end
      endcase
      index++;
    end
  endtask

  // ends the stream once every load and store of the cores' programs has been answered
  task automatic contention_watch(int expected_total, longint unsigned limit);
    longint unsigned start;
    int seen;
    int counted;
    start = pg_tb_pkg::cycle;
    seen = 0;
    counted = 0;
    while (!contention_stop) begin
      @(posedge clk);
      while (counted < observed_csr_accesses.size()) begin
        if (observed_csr_accesses[counted].initiator < NUM_CORES) seen++;
        counted++;
      end
      if (seen >= expected_total) contention_stop = 1'b1;
      if (pg_tb_pkg::cycle - start > limit) begin
        fail($sformatf("the cores made %0d of %0d register block accesses within %0d cycles", seen, expected_total,
                       limit));
        contention_stop = 1'b1;
      end
    end
  endtask

  task automatic test_regs_contention();
    bit ok;
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned issued;
    longint unsigned answered;
    longint unsigned host_quiet;
    longint unsigned bus_quiet;
    longint unsigned bus_service;
    longint unsigned bus_bound;
    longint unsigned host_bound;
    longint unsigned stream_start;
    longint unsigned stream_end;
    longint unsigned worst;
    longint unsigned debug_worst;
    longint unsigned total;
    int expected_loads[NUM_CORES];
    int loads[NUM_CORES];
    int stores[NUM_CORES];
    int clean;
    int contended;
    int expected_total;
    int debug_accesses;
    bit [31:0] samples[NUM_CORES][$];
    bit [31:0] debug_samples[$];

    // host access time with nothing else in the cluster, reads and writes one at a time
    boot_auto <= 1'b0;
    boot_table_addr <= 32'h0;
    reset_cluster();
    host_quiet = 0;
    for (int index = 0; index < 16; index++) begin
      u_host.direct_read((index % 2 == 0) ? `PG_REG_ID : `PG_REG_BARRIER_LIMIT, CONTENTION_ACCESS_LIMIT, value, resp,
                         issued, answered);
      check(resp == RESP_OKAY_CODE, $sformatf("quiet host read answered %0d", resp));
      if (answered - issued > host_quiet) host_quiet = answered - issued;
      u_host.direct_write((index % 2 == 0) ? `PG_REG_WIN_BASE : `PG_REG_BARRIER_LIMIT, 32'h0003_0000 + index, 4'hF,
                          CONTENTION_ACCESS_LIMIT, resp, issued, answered);
      check(resp == RESP_OKAY_CODE, $sformatf("quiet host write answered %0d", resp));
      if (answered - issued > host_quiet) host_quiet = answered - issued;
      repeat (4) @(posedge clk);
    end
    u_host.direct_idle();

    dbg_open(ok);
    if (!ok) return;

    // boot the programs; the host stays idle until core 0 has made its calibration loads
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_regs_contention(core));
      images[core].req[3] = 1'b1;
      expected_loads[core] = CONTENTION_PASSES * CONTENTION_LOADS_PER_PASS + ((core == 0) ? CONTENTION_CALIBRATION_LOADS : 0);
      skip_regs[core][CONTENTION_SAMPLE_REG] = 1'b1;
      for (int pass = 0; pass < CONTENTION_PASSES; pass++) skip_dtcm_word[core][CONTENTION_SAMPLES + 4 * pass] = 1'b1;
    end
    boot_cluster(BOOT_STRAP);
    run_model();
    begin
      longint unsigned start;
      int seen;
      start = pg_tb_pkg::cycle;
      seen = 0;
      while (seen < CONTENTION_CALIBRATION_LOADS && pg_tb_pkg::cycle - start < 300000) begin
        @(posedge clk);
        seen = 0;
        foreach (observed_csr_accesses[index]) if (observed_csr_accesses[index].initiator == 0) seen++;
      end
      check(seen >= CONTENTION_CALIBRATION_LOADS,
            $sformatf("core 0 made %0d register block loads after boot, expected %0d", seen,
                      CONTENTION_CALIBRATION_LOADS));
      if (seen < CONTENTION_CALIBRATION_LOADS) return;
    end

    // bus access time of core 0's loads that met no other access
    bus_quiet = 0;
    clean = 0;
    foreach (observed_csr_accesses[index]) begin
      bus_access_t access;
      bit alone;
      access = observed_csr_accesses[index];
      if (access.initiator != 0 || access.write) continue;
      alone = 1'b1;
      foreach (observed_csr_accesses[other])
        if (other != index && observed_csr_accesses[other].issued <= access.answered &&
            observed_csr_accesses[other].answered >= access.issued)
          alone = 1'b0;
      if (!alone) continue;
      clean++;
      if (access.answered - access.issued > bus_quiet) bus_quiet = access.answered - access.issued;
    end
    check(clean >= 4, $sformatf("only %0d of core 0's first loads met no other access", clean));
    check(bus_quiet > CONTENTION_SLICES, $sformatf("a quiet bus access took %0d cycles, no more than the slices",
                                                   bus_quiet));
    if (clean < 4 || bus_quiet <= CONTENTION_SLICES) return;
    bus_service = bus_quiet - CONTENTION_SLICES;
    bus_bound = bus_quiet + NUM_CORES * bus_service + (NUM_CORES + 1) * host_quiet;
    host_bound = 2 * host_quiet + 2 * bus_service;
    note($sformatf("quiet access times: host %0d, bus %0d (%0d samples); bounds: bus %0d, host %0d cycles",
                   host_quiet, bus_quiet, clean, bus_bound, host_bound));

    // the host reads and writes back to back until the cores are done
    expected_total = 0;
    for (int core = 0; core < NUM_CORES; core++) expected_total += expected_loads[core] + CONTENTION_PASSES;
    contention_host.delete();
    contention_writes.delete();
    contention_stop = 1'b0;
    stream_start = pg_tb_pkg::cycle + 1;
    contention_debug_data.delete();
    contention_debug_results.delete();
    fork
      contention_reader(CONTENTION_ACCESS_LIMIT);
      contention_writer(CONTENTION_ACCESS_LIMIT);
      contention_debugger();
      contention_watch(expected_total, 400000);
    join
    stream_end = pg_tb_pkg::cycle;
    u_host.direct_idle();

    // the debug module's writes, with the edges seen at its crossbar port
    begin
      int written;
      written = 0;
      foreach (observed_csr_accesses[index]) begin
        contention_access_t access;
        if (observed_csr_accesses[index].initiator != CONTENTION_DEBUG_PORT || !observed_csr_accesses[index].write)
          continue;
        access.offset = {16'h0, observed_csr_accesses[index].addr[15:0]};
        access.write = 1'b1;
        access.data = (written < contention_debug_data.size()) ? contention_debug_data[written] : 32'h0;
        access.resp = observed_csr_accesses[index].err;
        access.issued = observed_csr_accesses[index].issued;
        access.answered = observed_csr_accesses[index].answered;
        contention_writes[access.offset].push_back(access);
        written++;
      end
      check(written == contention_debug_data.size() && written > 0,
            $sformatf("%0d debug writes seen at the crossbar, %0d made", written, contention_debug_data.size()));
    end

    // host accesses: answer, value and bound
    worst = 0;
    total = 0;
    foreach (contention_host[index]) begin
      contention_access_t access;
      string allowed;
      bit possible;
      access = contention_host[index];
      if (access.resp != RESP_OKAY_CODE) continue;
      if (access.answered - access.issued > worst) worst = access.answered - access.issued;
      total += access.answered - access.issued;
      check(access.answered - access.issued <= host_bound,
            $sformatf("host %s of 0x%04h took %0d cycles (edges %0d to %0d), bound %0d", access.write ? "write" : "read",
                      access.offset, access.answered - access.issued, access.issued, access.answered, host_bound));
      if (access.write) continue;
      if (contention_host_written(access.offset)) begin
        possible = contention_value_possible(access.offset, access.data, access.issued, access.answered, allowed);
        check(possible,
              $sformatf("host read of 0x%04h (edges %0d to %0d) gave 0x%08h, possible:%s", access.offset,
                        access.issued, access.answered, access.data, allowed));
      end else begin
        bit unknown;
        bit [31:0] expected;
        expected = model.reg_read(int'(access.offset), unknown);
        check(!unknown && access.data == expected, $sformatf("host read of 0x%04h gave 0x%08h, model 0x%08h%s",
                                                             access.offset, access.data, expected,
                                                             unknown ? " (not modelled)" : ""));
      end
    end
    note($sformatf("host: %0d accesses in %0d cycles, longest %0d cycles, mean %0.2f", contention_host.size(),
                   stream_end - stream_start, worst, real'(total) / contention_host.size()));

    // bus accesses: count, answer, value and bound
    worst = 0;
    debug_worst = 0;
    total = 0;
    contended = 0;
    debug_accesses = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      loads[core] = 0;
      stores[core] = 0;
    end
    foreach (observed_csr_accesses[index]) begin
      bus_access_t access;
      string allowed;
      bit possible;
      int core;
      access = observed_csr_accesses[index];
      core = access.initiator;
      check(access.answered - access.issued <= bus_bound,
            $sformatf("initiator %0d %s of 0x%04h took %0d cycles (edges %0d to %0d), bound %0d", core,
                      access.write ? "write" : "read", access.addr[15:0], access.answered - access.issued,
                      access.issued, access.answered, bus_bound));
      if (core == CONTENTION_DEBUG_PORT) begin
        if (access.answered - access.issued > debug_worst) debug_worst = access.answered - access.issued;
        debug_accesses++;
        check(access.err == RESP_OKAY_CODE, $sformatf("debug access of 0x%04h answered %0d", access.addr[15:0],
                                                      access.err));
        if (!access.write && access.addr[15:0] == `PG_REG_WIN_BASE) begin
          debug_samples.push_back(access.rdata);
          possible = contention_value_possible(`PG_REG_WIN_BASE, access.rdata, access.issued, access.answered, allowed);
          check(possible,
                $sformatf("debug read of WIN_BASE (edges %0d to %0d) gave 0x%08h, possible:%s", access.issued,
                          access.answered, access.rdata, allowed));
        end
        continue;
      end
      check(core < NUM_CORES, $sformatf("register block access of initiator %0d", core));
      if (core >= NUM_CORES) continue;
      if (access.answered - access.issued > worst) worst = access.answered - access.issued;
      total += access.answered - access.issued;
      if (access.issued >= stream_start && access.answered <= stream_end) contended++;
      if (access.write) begin
        stores[core]++;
        check(access.addr[15:0] == `PG_REG_IRQ_ENABLE && access.err == RESP_DECERR_CODE,
              $sformatf("core %0d store to 0x%04h answered %0d, expected a refusal of IRQ_ENABLE", core,
                        access.addr[15:0], access.err));
        continue;
      end
      loads[core]++;
      check(access.err == RESP_OKAY_CODE, $sformatf("core %0d load of 0x%04h answered %0d", core, access.addr[15:0],
                                                    access.err));
      if (access.addr[15:0] == `PG_REG_WIN_BASE) begin
        samples[core].push_back(access.rdata);
        possible = contention_value_possible(`PG_REG_WIN_BASE, access.rdata, access.issued, access.answered, allowed);
        check(possible,
              $sformatf("core %0d load of WIN_BASE (edges %0d to %0d) gave 0x%08h, possible:%s", core, access.issued,
                        access.answered, access.rdata, allowed));
      end else begin
        bit unknown;
        bit [31:0] expected;
        expected = model.reg_read(int'(access.addr[15:0]), unknown);
        check(!unknown && access.rdata == expected, $sformatf("core %0d load of 0x%04h gave 0x%08h, model 0x%08h", core,
                                                              access.addr[15:0], access.rdata, expected));
      end
    end
    note($sformatf("cores: %0d accesses, %0d of them while the host streamed, longest %0d cycles, mean %0.2f",
                   observed_csr_accesses.size() - debug_accesses, contended, worst,
                   real'(total) / (observed_csr_accesses.size() - debug_accesses)));
    note($sformatf("debug module: %0d accesses, longest %0d cycles", debug_accesses, debug_worst));
    check(debug_samples.size() == contention_debug_results.size(),
          $sformatf("the debug module read WIN_BASE %0d times at the crossbar and reported %0d results",
                    debug_samples.size(), contention_debug_results.size()));
    foreach (debug_samples[index])
      if (index < contention_debug_results.size())
        check(debug_samples[index] == contention_debug_results[index],
              $sformatf("debug read %0d of WIN_BASE reported 0x%08h, the crossbar returned 0x%08h", index,
                        contention_debug_results[index], debug_samples[index]));
    check(2 * contended >= expected_total, $sformatf("only %0d of %0d core accesses met the host's stream", contended,
                                                     expected_total));
    for (int core = 0; core < NUM_CORES; core++) begin
      check(loads[core] == expected_loads[core] && stores[core] == CONTENTION_PASSES,
            $sformatf("core %0d: %0d loads and %0d stores of the register block, expected %0d and %0d", core,
                      loads[core], stores[core], expected_loads[core], CONTENTION_PASSES));
    end

    // the cores end, and what they kept of WIN_BASE is what the crossbar returned, never older
    // than a value they saw before
    wait_tasks_ended(expected_tasks_ended(), ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int pass = 0; pass < CONTENTION_PASSES && pass < samples[core].size(); pass++) begin
        logic [38:0] word;
        backdoor_read(core, CONTENTION_SAMPLES + 4 * pass, word);
        check(word[31:0] === samples[core][pass], $sformatf("core %0d WIN_BASE sample %0d holds 0x%08h, loaded 0x%08h",
                                                            core, pass, word[31:0], samples[core][pass]));
        if (pass > 0)
          check(samples[core][pass][31:16] >= samples[core][pass-1][31:16],
                $sformatf("core %0d read WIN_BASE 0x%08h after 0x%08h", core, samples[core][pass],
                          samples[core][pass-1]));
      end
    end
    compare_all();

    // the refusals and the last value of every written register
    reg_read(`PG_REG_FW_INFO, value);
    check(value[31] && value[15:8] == 8'((NUM_CORES * CONTENTION_PASSES > 255) ? 255 : NUM_CORES * CONTENTION_PASSES)
          && value[4:0] < 5'(NUM_CORES),
          $sformatf("FW_INFO 0x%08h, expected VALID, %0d refusals of a load-store port", value,
                    NUM_CORES * CONTENTION_PASSES));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[5] && value[6], $sformatf("IRQ_STATUS 0x%08h, expected the bus error and refusal bits", value));
    foreach (contention_writes[offset]) begin
      contention_access_t history[$];
      bit [31:0] last;
      history = contention_writes[offset];
      last = history[history.size()-1].data;
      reg_read(offset, value);
      check((value & contention_read_mask(offset)) == (last & contention_read_mask(offset)),
            $sformatf("register 0x%04h holds 0x%08h after the stream, last written 0x%08h", offset, value, last));
    end
  endtask
