  localparam int IRQ_LONG_LINE = 6;
  localparam bit [31:0] IRQ_EVENTS_FOLLOWED = 32'h01E9_0000;
  localparam bit [31:0] IRQ_DESC_ADDR = 32'h4030_0000;
  localparam bit [31:0] IRQ_XFER_SOURCE = 32'h4030_0100;
  localparam int IRQ_XFER_OFFSET = 'h8000;

  // a long handler: the vector branches to nops after the vectors, so the mask stays set
  // for a while
  function automatic void irq_put_long_vector(pg_program prog, int vbase, int source);
    int vector;
    int body;
    vector = vbase + 4 * (source + 1);
    body = vbase + 4 * (IRQ_SOURCES + 1);
    prog.put(vector, 0, enc_br(body - vector));
    void'(prog.place(vector, enc_mfsr(IRQ_EPC, SR_EPC)));
    void'(prog.place(vector + 1, enc_mfsr(IRQ_TAG, SR_CAUSE)));
    void'(prog.place(vector + 2, enc_ori(IRQ_TAG, IRQ_TAG, 16 * (source + 1))));
    while (prog.size() < body + 40) void'(prog.new_bundle());
    prog.put(body + 40, 0, enc_reti());
    void'(prog.place(body + 40, enc_stw(IRQ_EPC, IRQ_PTR, 0)));
    void'(prog.place(body + 41, enc_stw(IRQ_TAG, IRQ_PTR, 4)));
    void'(prog.place(body + 42, enc_addi(IRQ_PTR, IRQ_PTR, 8)));
  endfunction

  // exception vector: log, then continue behind the illegal bundle
  function automatic void irq_put_exception_vector(pg_program prog, int vbase, int resume);
    void'(prog.place(vbase, enc_mfsr(IRQ_EPC, SR_EPC)));
    void'(prog.place(vbase, enc_mfsr(IRQ_TAG, SR_CAUSE)));
    prog.put(vbase + 1, 0, enc_br(resume - (vbase + 1)));
    void'(prog.place(vbase + 1, enc_stw(IRQ_EPC, IRQ_PTR, 0)));
    void'(prog.place(vbase + 2, enc_stw(IRQ_TAG, IRQ_PTR, 4)));
    void'(prog.place(vbase + 3, enc_addi(IRQ_PTR, IRQ_PTR, 8)));
  endfunction

  // a long counted loop, optionally behind a refused store into the register block and an
  // illegal bundle
  function automatic pg_program irq_priority_program(int core, bit refused_store, bit illegal, bit [31:0] sources,
                                                     bit long_handler);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int bad;
    int vbase;
    prog = new(views[core]);
    irq_program_start(prog);
    for (int r = 4; r < 16; r++) begin
      regs.push_back(r);
      values.push_back(32'h2468_ACE1 * (r + 3 * core));
    end
    regs.push_back(16);
    values.push_back(`PG_ADDR_CSR_BASE + `PG_REG_IRQ_ROUTE + 4 * 31);
    prog.load_constants(regs, values);
    void'(prog.add1(enc_movi(17, STORE_AREA)));
    bad = -1;
    if (refused_store) begin
      void'(prog.add1(enc_stw(4, 16, 0)));
      void'(prog.add1(enc_ldw(20, 16, 0)));
    end
    // the illegal bundle comes well after the refused store, so that the events of the store
    // are taken before it
    void'(prog.add1(enc_loop(0, 40, 6)));
    for (int index = 0; index < 6; index++) void'(irq_alu_bundle(prog, 60 + index));
    if (illegal) begin
      bad = prog.new_bundle();
      prog.put(bad, 0, 32'hC000_0000);
    end
    void'(prog.add1(enc_loop(0, 2000, 10)));
    for (int index = 0; index < 10; index++) void'(irq_alu_bundle(prog, 50 + index));
    void'(prog.add2(enc_stw(4, 17, 0), enc_stw(5, 17, 4)));
    prog.finish();
    vbase = (prog.size() + 3) & ~3;
    for (int source = 0; source < IRQ_SOURCES; source++)
      if (sources[source] && !(long_handler && source == IRQ_LONG_LINE)) irq_put_vector(prog, vbase, source);
    if (long_handler) irq_put_long_vector(prog, vbase, IRQ_LONG_LINE);
    if (illegal) irq_put_exception_vector(prog, vbase, bad + 1);
    irq_vbase[core] = vbase;
    return prog;
  endfunction

  task automatic irq_pulse_lines(bit [IRQ_LINES_USED-1:0] lines);
    @(posedge clk);
    for (int line = 0; line < IRQ_LINES_USED; line++) begin
      if (!lines[line]) continue;
      irq_edges[line]++;
      if (model.irq_pending[line]) irq_merged[line]++;
      else begin
        model.irq_raise(line);
        irq_raised_at[line] = pg_tb_pkg::cycle + 1;
        if (irq_eligible_at[line] < pg_tb_pkg::cycle + 1 + IRQ_LINE_DELAY)
          irq_eligible_at[line] = pg_tb_pkg::cycle + 1 + IRQ_LINE_DELAY;
      end
    end
    irq_in <= irq_in | lines;
    repeat (2) @(posedge clk);
    irq_in <= irq_in & ~lines;
    @(posedge clk);
  endtask

  // the latest take of a source, as an index into the order of takes
  function automatic int irq_take_index(int source);
    for (int index = irq_order_source.size() - 1; index >= 0; index--)
      if (irq_order_source[index] == source) return index;
    return -1;
  endfunction

  // several sources pending at once, ties, ENABLE, routes to another task, the mask during a
  // handler, host clears, IRQ_PENDING reads and the cluster events
  task automatic test_irq_priority();
    bit ok;
    bit [31:0] value;
    bit [1:0] resp;
    int exception_core;
    bit [31:0] followed;
    irq_setup();
    check_legality = 0;
    exception_core = (NUM_CORES > 1) ? 1 : 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] sources;
      sources = (core == 0) ? 32'h01E9_01FC : 32'h0000_0100;
      images[core].take(irq_priority_program(core, core == 0, core == exception_core, sources, core == 0));
      fill_data(images[core], 16, 32'h7100 + core);
      images[core].req[3] = 1'b1;
    end

    // routes before boot: the events and the lines of core 0, line 8 to task 1
    irq_boot_routes[`PG_IRQ_SRC_BOOT_DONE] = {4'd2, 1'b1, 3'd0};
    irq_boot_routes[`PG_IRQ_SRC_EXCEPTION] = {4'd5, 1'b1, 3'd0};
    irq_boot_routes[`PG_IRQ_SRC_BUS_ERROR] = {4'd6, 1'b1, 3'd0};
    irq_boot_routes[`PG_IRQ_SRC_FIREWALL] = {4'd7, 1'b1, 3'd0};
    irq_boot_routes[`PG_IRQ_SRC_XFER_DONE] = {4'd3, 1'b1, 3'd0};
    irq_boot_routes[`PG_IRQ_SRC_XFER_ERROR] = {4'd3, 1'b1, 3'd0};
    irq_boot_routes[IRQ_LONG_LINE] = {4'd12, 1'b1, 3'd0};
    irq_boot_routes[2] = {4'd4, 1'b1, 3'd0};
    irq_boot_routes[3] = {4'd9, 1'b1, 3'd0};
    irq_boot_routes[4] = {4'd9, 1'b1, 3'd0};
    irq_boot_routes[5] = {4'd9, 1'b0, 3'd0};
    irq_boot_routes[7] = {4'd1, 1'b0, 3'd0};
    irq_boot_routes[8] = {4'd8, 1'b1, 3'd1};
    irq_expect_event(`PG_IRQ_SRC_BOOT_DONE);
    irq_expect_event(`PG_IRQ_SRC_EXCEPTION);
    irq_expect_event(`PG_IRQ_SRC_BUS_ERROR);
    irq_expect_event(`PG_IRQ_SRC_FIREWALL);
    u_mem.set_backpressure(80);
    u_mem.set_latency(1, 4);
    irq_boot(BOOT_FETCH);
    wait_boot_done(ok);
    if (!ok) return;

    // boot done, the refused store (firewall and bus error) and the exception
    irq_wait_takes(`PG_IRQ_SRC_BOOT_DONE, 1, 4000, "boot done", ok);
    irq_wait_takes(`PG_IRQ_SRC_BUS_ERROR, 1, 4000, "bus error of a refused store", ok);
    irq_wait_takes(`PG_IRQ_SRC_FIREWALL, 1, 4000, "firewall refusal of a store", ok);
    irq_wait_takes(`PG_IRQ_SRC_EXCEPTION, 1, 4000, $sformatf("exception of core %0d", exception_core), ok);

    // three lines raised while the long handler holds the mask: the tie goes to line 3, then
    // line 4, then the lower priority of line 2, each after the RETI of the one before
    irq_pulse(IRQ_LONG_LINE);
    irq_wait_takes(IRQ_LONG_LINE, 1, 4000, "long handler", ok);
    if (ok) begin
      irq_pulse_lines(16'b0000_0000_0001_1100);
      irq_wait_takes(2, 1, 4000, "lines 2 to 4", ok);
      check(irq_take_index(IRQ_LONG_LINE) < irq_take_index(3) && irq_take_index(3) < irq_take_index(4) &&
            irq_take_index(4) < irq_take_index(2),
            $sformatf("takes of lines 6, 3, 4, 2 at positions %0d, %0d, %0d, %0d, expected in this order",
                      irq_take_index(IRQ_LONG_LINE), irq_take_index(3), irq_take_index(4), irq_take_index(2)));
    end

    // ENABLE off holds a pending line, ENABLE on delivers it
    irq_pulse(5);
    repeat (300) @(posedge clk);
    check(irq_takes_seen[5] == 0, "line 5 taken with ENABLE clear");
    irq_check_pending(32'h0000_FFFF, "with line 5 disabled");
    irq_route_write(5, 0, 1'b1, 9);
    irq_wait_takes(5, 1, 2000, "line 5 after ENABLE", ok);

    // a host clear of a disabled pending line; enabling it later delivers nothing
    irq_pulse(7);
    repeat (20) @(posedge clk);
    irq_check_pending(32'h0000_FFFF, "with line 7 pending");
    irq_host_clear(32'h0000_0080);
    irq_check_pending(32'h0000_FFFF, "after the host cleared line 7");
    irq_route_write(7, 0, 1'b1, 1);
    repeat (300) @(posedge clk);
    check(irq_takes_seen[7] == 0, "line 7 taken after the host cleared it");
    irq_route_write(7, 0, 1'b0, 1);

    // route to another task: core 1 takes it, and without a task 1 it stays pending
    irq_pulse(8);
    if (NUM_CORES > 1) begin
      irq_wait_takes(8, 1, 2000, "line 8 routed to task 1", ok);
      check(irq_takes_by_core[model.remap[1]][8] == 1, "line 8 not taken by the core of task 1");
    end else begin
      repeat (300) @(posedge clk);
      check(irq_takes_seen[8] == 0, "line 8 taken, though task 1 names no core");
      irq_check_pending(32'h0000_FFFF, "with line 8 routed to a task that no core runs");
    end

    // transfer done and transfer error through XFER_0
    for (int word = 0; word < 8; word++) ext_write32(IRQ_XFER_SOURCE + 4 * word, 32'hC0DE_0000 + word);
    ext_write32(IRQ_DESC_ADDR, IRQ_XFER_SOURCE);
    ext_write32(IRQ_DESC_ADDR + 4, `PG_ADDR_DTCM_BASE + IRQ_XFER_OFFSET);
    ext_write32(IRQ_DESC_ADDR + 8, 32);
    ext_write32(IRQ_DESC_ADDR + 12, 0);
    irq_expect_event(`PG_IRQ_SRC_XFER_DONE);
    reg_write(xfer_reg(0, `PG_XFER_DESC), IRQ_DESC_ADDR);
    reg_write(xfer_reg(0, `PG_XFER_CTRL), 32'h1);
    irq_wait_takes(`PG_IRQ_SRC_XFER_DONE, 1, 4000, "transfer done", ok);
    reg_read(xfer_reg(0, `PG_XFER_STATUS), value);
    check(value[2:0] == 3'b010, $sformatf("XFER_0 STATUS 0x%02h after the chain, expected DONE", value));
    for (int word = 0; word < 8; word++) model.dtcm_write32(0, IRQ_XFER_OFFSET + 4 * word, 32'hC0DE_0000 + word);

    ext_write32(IRQ_DESC_ADDR + 8, 8);
    irq_expect_event(`PG_IRQ_SRC_XFER_ERROR);
    reg_write(xfer_reg(0, `PG_XFER_CTRL), 32'h1);
    irq_wait_takes(`PG_IRQ_SRC_XFER_ERROR, 1, 4000, "transfer error", ok);
    reg_read(xfer_reg(0, `PG_XFER_STATUS), value);
    check(value[2] == 1'b1 && value[5:4] == RESP_SLVERR_CODE,
          $sformatf("XFER_0 STATUS 0x%02h after a length of 8, expected ERROR with SLVERR", value));

    // a refused host write: only the core's repair port writes KEY
    irq_expect_event(`PG_IRQ_SRC_FIREWALL);
    u_host.write32(repair_reg(0, `PG_REP_KEY), 32'h4B45_5931, resp);
    check(resp == RESP_DECERR_CODE, $sformatf("host write of KEY answered %0d, expected a refusal", resp));
    irq_wait_takes(`PG_IRQ_SRC_FIREWALL, 2, 4000, "firewall refusal of a host write", ok);

    // every route reads back as written, and the pending bits the testbench follows
    for (int source = 0; source < IRQ_SOURCES; source++) begin
      reg_read(`PG_REG_IRQ_ROUTE + 4 * source, value);
      check(value == model.reg_read32(`PG_REG_IRQ_ROUTE + 4 * source),
            $sformatf("IRQ_ROUTE_%0d reads 0x%08h, model 0x%08h", source, value,
                      model.reg_read32(`PG_REG_IRQ_ROUTE + 4 * source)));
    end
    // the events still set their IRQ_STATUS bits, whatever became of the pending bits
    reg_read(`PG_REG_IRQ_STATUS, value);
    check((value & 32'h69) == 32'h69, $sformatf("IRQ_STATUS 0x%02h, expected boot done, core exception, bus error and firewall set",
                                                value));
    followed = 32'h0000_FFFF | IRQ_EVENTS_FOLLOWED;
    irq_check_pending(followed, "after the events");
    for (int source = 16; source < IRQ_SOURCES; source++)
      check(irq_expected_events[source] == 0, $sformatf("event source %0d raised but not taken", source));
    irq_finish_run(followed);
  endtask
