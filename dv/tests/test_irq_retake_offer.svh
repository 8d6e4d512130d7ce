  // two lines of one task, the high one with a longer handler
  localparam int IRQ_RETAKE_HIGH = 6;
  localparam int IRQ_RETAKE_LOW = 3;
  localparam int IRQ_RETAKE_HIGH_PRIORITY = 9;
  localparam int IRQ_RETAKE_LOW_PRIORITY = 7;
  localparam int IRQ_RETAKE_BODY = 12;
  localparam int IRQ_RETAKE_FIRST_DELAY = 10;
  localparam int IRQ_RETAKE_LAST_DELAY = 33;

  // a long loop of ALU bundles, in which every boundary is eligible, then the vector of the
  // low line and a handler of the high line that counts its entries in r20 and r21
  function automatic pg_program irq_retake_program(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int vbase;
    int vector;
    int body;
    prog = new(views[core]);
    irq_program_start(prog);
    for (int r = 4; r < 16; r++) begin
      regs.push_back(r);
      values.push_back(32'h3C5A_9617 * (r + 11 * core));
    end
    prog.load_constants(regs, values);
    void'(prog.add2(enc_movi(17, STORE_AREA), enc_movi(20, 0)));
    void'(prog.add1(enc_loop(0, 1600, 8)));
    for (int index = 0; index < 8; index++) void'(irq_alu_bundle(prog, 90 + index));
    void'(prog.add2(enc_stw(4, 17, 0), enc_stw(20, 17, 4)));
    void'(prog.add1(enc_stw(21, 17, 8)));
    prog.finish();

    vbase = (prog.size() + 3) & ~3;
    irq_put_vector(prog, vbase, IRQ_RETAKE_LOW);
    vector = vbase + 4 * (IRQ_RETAKE_HIGH + 1);
    body = vbase + 4 * (IRQ_SOURCES + 1);
    prog.put(vector, 0, enc_br(body - vector));
    void'(prog.place(vector, enc_mfsr(IRQ_EPC, SR_EPC)));
    void'(prog.place(vector + 1, enc_mfsr(IRQ_TAG, SR_CAUSE)));
    void'(prog.place(vector + 2, enc_ori(IRQ_TAG, IRQ_TAG, 16 * (IRQ_RETAKE_HIGH + 1))));
    for (int index = 0; index < IRQ_RETAKE_BODY; index++)
      void'(prog.place(body + index, (index % 2 == 0) ? enc_addi(20, 20, 1) : enc_xor_(21, 21, 20)));
    prog.put(body + IRQ_RETAKE_BODY, 0, enc_reti());
    void'(prog.place(body + IRQ_RETAKE_BODY, enc_stw(IRQ_EPC, IRQ_PTR, 0)));
    void'(prog.place(body + IRQ_RETAKE_BODY + 1, enc_stw(IRQ_TAG, IRQ_PTR, 4)));
    void'(prog.place(body + IRQ_RETAKE_BODY + 2, enc_addi(IRQ_PTR, IRQ_PTR, 8)));
    irq_vbase[core] = vbase;
    return prog;
  endfunction

  // The two lines rise together and the high one is taken. It rises again at a delay swept
  // over the end of its handler, so that it becomes pending just before, during and after
  // the take of the low line. Either is legal as long as each edge is taken once and the
  // high line is never passed over once it had been offered for the bound.
  task automatic test_irq_retake_offer();
    bit ok;
    int core;
    int delays_low_first;
    int delays_high_first;
    pg_task_image image;
    irq_setup();
    image = new(0);
    image.take(irq_retake_program(0));
    fill_data(image, 16, 32'h6A00);
    image.req[3] = 1'b1;
    images.delete();
    images.push_back(image);
    irq_boot_routes[IRQ_RETAKE_HIGH] = {4'(IRQ_RETAKE_HIGH_PRIORITY), 1'b1, 3'd0};
    irq_boot_routes[IRQ_RETAKE_LOW] = {4'(IRQ_RETAKE_LOW_PRIORITY), 1'b1, 3'd0};
    u_mem.set_backpressure(100);
    u_mem.set_latency(2, 2);
    irq_boot(BOOT_FETCH);
    wait_boot_done(ok);
    if (!ok) return;
    core = model.remap[0];
    irq_wait_issues(core, 60, 20000, ok);
    if (!ok) return;

    delays_low_first = 0;
    delays_high_first = 0;
    for (int delay = IRQ_RETAKE_FIRST_DELAY; delay <= IRQ_RETAKE_LAST_DELAY; delay++) begin
      longint unsigned pair_cycle;
      int first;
      int high_takes;
      int low_takes;
      int merged;
      int order[$];
      string order_text;
      first = irq_order_source.size();
      high_takes = irq_takes_seen[IRQ_RETAKE_HIGH];
      low_takes = irq_takes_seen[IRQ_RETAKE_LOW];

      // both lines in one cycle, then the high line again
      irq_pulse_lines(IRQ_LINES_USED'((1 << IRQ_RETAKE_HIGH) | (1 << IRQ_RETAKE_LOW)));
      pair_cycle = irq_raised_at[IRQ_RETAKE_HIGH];
      require(irq_raised_at[IRQ_RETAKE_LOW] == pair_cycle, "test setup: the two lines rose in different cycles");
      while (pg_tb_pkg::cycle + 2 < pair_cycle + longint'(delay)) @(posedge clk);
      merged = irq_merged[IRQ_RETAKE_HIGH];
      irq_pulse(IRQ_RETAKE_HIGH);
      if (irq_merged[IRQ_RETAKE_HIGH] != merged) begin
        fail($sformatf("test setup: at delay %0d the high line rose again before its first take was seen", delay));
        return;
      end
      require(irq_raised_at[IRQ_RETAKE_HIGH] == pair_cycle + longint'(delay),
              $sformatf("test setup: the high line rose again %0d cycles after the pair, planned %0d",
                        irq_raised_at[IRQ_RETAKE_HIGH] - pair_cycle, delay));

      irq_wait_takes(IRQ_RETAKE_HIGH, high_takes + 2, 2000, $sformatf("delay %0d, high line", delay), ok);
      if (!ok) return;
      irq_wait_takes(IRQ_RETAKE_LOW, low_takes + 1, 2000, $sformatf("delay %0d, low line", delay), ok);
      if (!ok) return;

      // high first, then the other two in either order, each edge once
      order_text = "";
      for (int index = first; index < irq_order_source.size(); index++) begin
        order.push_back(irq_order_source[index]);
        order_text = {order_text, $sformatf(" %0d", irq_order_source[index])};
      end
      check(order.size() == 3 && order[0] == IRQ_RETAKE_HIGH &&
            ((order[1] == IRQ_RETAKE_LOW && order[2] == IRQ_RETAKE_HIGH) ||
             (order[1] == IRQ_RETAKE_HIGH && order[2] == IRQ_RETAKE_LOW)),
            $sformatf("delay %0d: takes of sources%s, expected %0d first and then %0d and %0d once each", delay,
                      order_text, IRQ_RETAKE_HIGH, IRQ_RETAKE_HIGH, IRQ_RETAKE_LOW));
      if (order.size() == 3 && order[1] == IRQ_RETAKE_LOW) delays_low_first++;
      else delays_high_first++;
      note($sformatf("delay %0d: takes of sources%s", delay, order_text));
      repeat (20 + (delay * 7) % 13) @(posedge clk);
    end
    note($sformatf("high line taken again before the low one at %0d delays, after it at %0d", delays_high_first,
                   delays_low_first));
    check(delays_high_first > 0 && delays_low_first > 0,
          "the sweep did not reach both orders of the second and third take");

    check(irq_takes_by_core[core][IRQ_RETAKE_HIGH] == 2 * (IRQ_RETAKE_LAST_DELAY - IRQ_RETAKE_FIRST_DELAY + 1) &&
          irq_takes_by_core[core][IRQ_RETAKE_LOW] == IRQ_RETAKE_LAST_DELAY - IRQ_RETAKE_FIRST_DELAY + 1,
          $sformatf("core %0d took the high line %0d times and the low one %0d times", core,
                    irq_takes_by_core[core][IRQ_RETAKE_HIGH], irq_takes_by_core[core][IRQ_RETAKE_LOW]));
    irq_finish_run(32'h0000_FFFF);
  endtask
