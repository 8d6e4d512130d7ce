  // line 5 routed to task 0, whose REMAP entry the host moves between cores 0 and 1
  localparam int IRQ_REMAP_LINE = 5;
  localparam int IRQ_REMAP_PRIORITY = 6;
  localparam int IRQ_REMAP_PASSES = 1400;
  localparam int IRQ_REMAP_BODY = 10;
  localparam int IRQ_REMAP_MARGIN = 6;
  localparam int IRQ_REMAP_WAIT = 300;
  localparam int IRQ_REMAP_QUIET = 80;
  localparam bit [31:0] IRQ_REMAP_TAG = 32'(4 + 16 * (IRQ_REMAP_LINE + 1));

  int irq_remap_loop_at[NUM_CORES];

  // a long loop of ALU bundles, then r4, the handler count in r20 and the log pointer stored;
  // the vector logs EPC and CAUSE and counts its entries in r20
  function automatic pg_program irq_remap_program(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int vbase;
    prog = new(views[core]);
    irq_program_start(prog);
    for (int r = 4; r < 16; r++) begin
      regs.push_back(r);
      values.push_back(32'h5B1D_07E3 * (r + 7 * core));
    end
    prog.load_constants(regs, values);
    void'(prog.add2(enc_movi(17, STORE_AREA), enc_movi(20, 0)));
    irq_remap_loop_at[core] = prog.add1(enc_loop(0, IRQ_REMAP_PASSES, IRQ_REMAP_BODY + 2));
    for (int index = 0; index < IRQ_REMAP_BODY + 2; index++) void'(irq_alu_bundle(prog, 40 + index + core));
    void'(prog.add2(enc_stw(4, 17, 0), enc_stw(20, 17, 4)));
    void'(prog.add1(enc_stw(IRQ_PTR, 17, 8)));
    prog.finish();

    vbase = irq_add_vectors(prog, 32'(1) << IRQ_REMAP_LINE);
    void'(prog.place(vbase + 4 * (IRQ_REMAP_LINE + 1) + 2, enc_addi(20, 20, 1)));
    irq_vbase[core] = vbase;
    return prog;
  endfunction

  // takes of any source since the marks
  function automatic int irq_remap_new_takes(int marks[NUM_CORES]);
    int count;
    count = 0;
    for (int core = 0; core < NUM_CORES; core++) count += observed_irq_takes[core].size() - marks[core];
    return count;
  endfunction

  // One move: the host writes REMAP_0 from one core to the other, and the line rises offset
  // cycles after the write is first presented. The rules give the core when the move is
  // complete before the edge (the new core) or when the old core had its offer and an
  // eligible boundary before the write (the old core); in between either core may take the
  // line, once. The specification does not say when a register write takes effect, so the
  // write response is taken as the point by which the move is complete. The reference judges
  // a take against the remap table as it reads it, so it is held back during the move and
  // then gets the table of the core the rules allowed.
  task automatic irq_remap_move(int offset, int from_core, int to_core, output int taker, output int rule_core,
                                output bit ok);
    longint start;
    longint unsigned issued;
    longint unsigned answered;
    longint unsigned edge_cycle;
    longint unsigned deadline;
    bit [1:0] resp;
    bit [31:0] value;
    int marks[NUM_CORES];
    int found;
    irq_seen_t seen;
    string where;
    ok = 0;
    taker = -1;
    rule_core = -1;
    for (int core = 0; core < NUM_CORES; core++) marks[core] = observed_irq_takes[core].size();
    irq_reference_on = 0;

    // the write is presented one cycle after its call and the edge two after the pulse's
    @(posedge clk);
    start = longint'(pg_tb_pkg::cycle) + 2 + ((offset < 1) ? 1 - offset : 0);
    fork
      begin
        while (longint'(pg_tb_pkg::cycle) < start) @(posedge clk);
        u_host.direct_write(`PG_REG_REMAP_BASE, 32'(to_core), 4'hF, 64, resp, issued, answered);
        u_host.direct_idle();
      end
      begin
        while (longint'(pg_tb_pkg::cycle) < start + offset - 1) @(posedge clk);
        irq_pulse(IRQ_REMAP_LINE);
      end
    join
    edge_cycle = irq_raised_at[IRQ_REMAP_LINE];
    where = $sformatf("move of task 0 from core %0d to %0d, edge %0d cycles after the write", from_core, to_core,
                      offset);
    check(resp == RESP_OKAY_CODE, $sformatf("%s: REMAP_0 write answered %0d", where, resp));
    require(longint'(edge_cycle) - longint'(issued) == longint'(offset),
            $sformatf("test setup: %s rose %0d cycles after the write", where,
                      longint'(edge_cycle) - longint'(issued)));

    deadline = ((answered > edge_cycle) ? answered : edge_cycle) + IRQ_REMAP_WAIT;
    while (irq_remap_new_takes(marks) == 0 && pg_tb_pkg::cycle < deadline) @(posedge clk);
    repeat (IRQ_REMAP_QUIET) @(posedge clk);

    // the takes of the move
    found = 0;
    for (int core = 0; core < NUM_CORES; core++)
      for (int index = marks[core]; index < observed_irq_takes[core].size(); index++) begin
        if (found == 0 || observed_irq_takes[core][index].cycle < seen.cycle) begin
          seen = observed_irq_takes[core][index];
          taker = core;
        end
        found++;
        note($sformatf("%s: core %0d took source %0d at cycle %0d (write %0d to %0d, edge %0d)", where, core,
                       observed_irq_takes[core][index].source, observed_irq_takes[core][index].cycle, issued,
                       answered, edge_cycle));
      end
    check(found == 1, $sformatf("%s: %0d takes within %0d cycles, expected one", where, found,
                                deadline + IRQ_REMAP_QUIET - edge_cycle));
    if (found == 0) begin
      irq_reference_on = 1;
      return;
    end
    check(seen.source == IRQ_REMAP_LINE, $sformatf("%s: core %0d took source %0d", where, taker, seen.source));

    if (answered <= edge_cycle) rule_core = to_core;
    else if (issued > edge_cycle + IRQ_LINE_DELAY + IRQ_OFFER_DELAY + IRQ_MARGIN) rule_core = from_core;
    if (rule_core >= 0)
      check(taker == rule_core, $sformatf("%s: taken by core %0d, the rules give core %0d", where, taker, rule_core));
    else
      check(taker == from_core || taker == to_core,
            $sformatf("%s: taken by core %0d, expected core %0d or %0d", where, taker, from_core, to_core));
    if (taker == to_core)
      check(seen.cycle > issued, $sformatf("%s: core %0d took the line at cycle %0d, before the write at %0d", where,
                                           taker, seen.cycle, issued));

    // the new core owes its take from the later of the pending bit and the move
    if (taker == to_core && irq_eligible_at[IRQ_REMAP_LINE] < answered) irq_eligible_at[IRQ_REMAP_LINE] = answered;
    model.set_remap(0, taker);
    irq_reference_on = 1;
    @(negedge clk);
    @(negedge clk);
    model.set_remap(0, to_core);

    reg_read(`PG_REG_REMAP_BASE, value);
    check(value == 32'(to_core), $sformatf("%s: REMAP_0 reads 0x%08h", where, value));
    irq_check_pending(32'(1) << IRQ_REMAP_LINE, $sformatf("after the %s", where));
    ok = 1;
  endtask

  // Two tasks loop on cores 0 and 1, and the line is routed to task 0. The host moves task
  // 0 to the other core at offsets swept from well before the edge of the line to well
  // after its take, one move in each direction per offset. Every edge must be taken exactly
  // once, by the core the rules give, and the handlers' own counts and logs must agree.
  task automatic test_irq_remap_offer();
    bit ok;
    bit [1:0] resp;
    bit [31:0] value;
    longint unsigned issued;
    longint unsigned answered;
    int take_latency;
    int write_latency;
    int first_offset;
    int last_offset;
    int home;
    int expected_takes[2];
    int rule_points[2];
    int free_points[2];
    int moves;
    if (NUM_CORES < 2) begin
      fail("the case needs a second core to move the task to");
      return;
    end
    irq_setup();
    images.delete();
    for (int core = 0; core < 2; core++) begin
      pg_task_image image;
      image = new(core);
      image.take(irq_remap_program(core));
      fill_data(image, 16, 32'h7100 + core);
      image.req[3] = 1'b1;
      images.push_back(image);
    end
    irq_boot_routes[IRQ_REMAP_LINE] = {4'(IRQ_REMAP_PRIORITY), 1'b1, 3'd0};
    irq_boot(BOOT_FETCH);
    wait_boot_done(ok);
    if (!ok) return;
    check(model.remap[0] == 0 && model.remap[1] == 1, "model: tasks 0 and 1 not on cores 0 and 1");
    for (int core = 0; core < 2; core++) begin
      irq_wait_issues(core, irq_remap_loop_at[core] + 8, 20000, ok);
      if (!ok) return;
    end

    // calibration: the take of core 0 with no move, and a write of REMAP_0 that changes nothing
    irq_pulse(IRQ_REMAP_LINE);
    irq_wait_takes(IRQ_REMAP_LINE, 1, 2000, "calibration", ok);
    if (!ok) return;
    take_latency = int'(observed_irq_takes[0][observed_irq_takes[0].size() - 1].cycle - irq_raised_at[IRQ_REMAP_LINE]);
    @(posedge clk);
    u_host.direct_write(`PG_REG_REMAP_BASE, 32'h0, 4'hF, 64, resp, issued, answered);
    u_host.direct_idle();
    check(resp == RESP_OKAY_CODE, $sformatf("calibration: REMAP_0 write answered %0d", resp));
    write_latency = int'(answered - issued);
    first_offset = -(take_latency + IRQ_REMAP_MARGIN);
    last_offset = write_latency + IRQ_REMAP_MARGIN;
    note($sformatf("line taken %0d cycles after its edge, REMAP write answered %0d cycles after it was presented; offsets %0d to %0d",
                   take_latency, write_latency, first_offset, last_offset));
    expected_takes[0] = 1;
    expected_takes[1] = 0;
    rule_points = '{0, 0};
    free_points = '{0, 0};

    // the sweep, each offset in both directions
    home = 0;
    moves = 0;
    for (int offset = first_offset; offset <= last_offset; offset++)
      for (int direction = 0; direction < 2; direction++) begin
        int taker;
        int rule_core;
        irq_remap_move(offset, home, 1 - home, taker, rule_core, ok);
        if (!ok) return;
        moves++;
        if (taker == 0 || taker == 1) expected_takes[taker]++;
        if (rule_core >= 0) rule_points[rule_core == 1 - home]++;
        else free_points[taker == 1 - home]++;
        home = 1 - home;
        repeat (10 + ((offset * 7 + direction * 5) & 15)) @(posedge clk);
      end
    note($sformatf("%0d moves: the rules gave the old core at %0d and the new one at %0d; between them the old core took %0d and the new one %0d",
                   moves, rule_points[0], rule_points[1], free_points[0], free_points[1]));
    check(rule_points[0] > 0 && rule_points[1] > 0, "the sweep did not reach both cores that the rules give");

    // both tasks still ran through the whole sweep
    reg_read(`PG_REG_STATUS, value);
    check(value[9:8] == 2'b00, $sformatf("STATUS 0x%08h after the sweep, a task ended before it", value));
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[7:0] == 8'h01, $sformatf("IRQ_STATUS 0x%02h after the sweep, expected boot done alone", value[7:0]));

    irq_finish_run(32'h0000_FFFF);

    // the handlers' own counts and logs
    for (int core = 0; core < 2; core++) begin
      bit [31:0] base;
      bit [31:0] count;
      bit [31:0] pointer;
      base = `PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT);
      window_read(base + STORE_AREA + 4, count, resp);
      window_read(base + STORE_AREA + 8, pointer, resp);
      check(count == 32'(expected_takes[core]) && pointer == IRQ_LOG_BASE + 8 * expected_takes[core],
            $sformatf("core %0d handler count %0d and log pointer 0x%04h, expected %0d entries", core, count, pointer,
                      expected_takes[core]));
      for (int entry = 0; entry < expected_takes[core] && entry < 64; entry++) begin
        bit [31:0] epc;
        bit [31:0] tag;
        window_read(base + IRQ_LOG_BASE + 8 * entry, epc, resp);
        window_read(base + IRQ_LOG_BASE + 8 * entry + 4, tag, resp);
        check(tag == IRQ_REMAP_TAG && epc > irq_remap_loop_at[core] && epc <= irq_remap_loop_at[core] + IRQ_REMAP_BODY + 2,
              $sformatf("core %0d log entry %0d: EPC %0d and tag 0x%02h, expected the loop and 0x%02h", core, entry,
                        epc, tag, IRQ_REMAP_TAG));
      end
    end
    check(expected_takes[0] + expected_takes[1] == moves + 1,
          $sformatf("%0d takes of the line for %0d edges", expected_takes[0] + expected_takes[1], moves + 1));

    // every assigned task ended
    value = '0;
    for (int poll = 0; poll < 10 && !value[2]; poll++) reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[7:0] == 8'h05, $sformatf("IRQ_STATUS 0x%02h at the end, expected boot done and all tasks ended",
                                         value[7:0]));
  endtask
