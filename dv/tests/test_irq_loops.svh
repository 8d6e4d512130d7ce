  // two dependent ALU operations on registers 4 to 15, different for each salt
  function automatic int irq_alu_bundle(pg_program prog, int salt);
    int first;
    int second;
    first = 4 + salt % 12;
    second = 4 + (salt * 5 + 3) % 12;
    if (second == first) second = 4 + (first - 3) % 12;
    return prog.add2(enc_add(first, first, second), enc_xor_(second, second, 4 + (salt + 7) % 12));
  endfunction

  // zero-overhead loops of every shape: a single loop, nests whose inner end is inside the
  // outer body or on its last bundle, and a loop end in the first delay slot of a branch
  function automatic pg_program irq_loop_shapes(int core, bit [31:0] sources);
    pg_program prog;
    int setup;
    int inner;
    int regs[$];
    bit [31:0] values[$];
    prog = new(views[core]);
    irq_program_start(prog);
    for (int r = 4; r < 16; r++) begin
      regs.push_back(r);
      values.push_back(32'h1357_9BDF * (r + core));
    end
    prog.load_constants(regs, values);
    void'(prog.add2(enc_movi(16, DATA_DST), enc_movi(17, STORE_AREA)));

    // single loop: the back edge on every sixth bundle
    void'(prog.add1(enc_loop(0, 300, 8)));
    for (int index = 0; index < 8; index++) void'(irq_alu_bundle(prog, index));

    // nest, inner end inside the outer body
    setup = prog.add1(enc_loop(0, 40, 12));
    void'(irq_alu_bundle(prog, 20));
    void'(irq_alu_bundle(prog, 21));
    void'(irq_alu_bundle(prog, 22));
    inner = prog.size();
    prog.put(inner, 0, enc_loop(1, 6, 6));
    void'(prog.place(inner, enc_add(18, 18, 4)));
    void'(irq_alu_bundle(prog, 23));
    void'(irq_alu_bundle(prog, 24));
    for (int index = 0; index < 4; index++) void'(irq_alu_bundle(prog, 25 + index));
    void'(irq_alu_bundle(prog, 29));
    void'(irq_alu_bundle(prog, 30));
    if (prog.size() - 1 != setup + 12) $fatal(1, "irq_loop_shapes: first nest ends at %0d", prog.size() - 1);

    // nest, inner end on the outer end
    setup = prog.add1(enc_loop(0, 30, 9));
    void'(irq_alu_bundle(prog, 31));
    void'(irq_alu_bundle(prog, 32));
    void'(irq_alu_bundle(prog, 33));
    inner = prog.size();
    prog.put(inner, 0, enc_loop(1, 5, 5));
    void'(prog.place(inner, enc_add(19, 19, 5)));
    void'(irq_alu_bundle(prog, 34));
    void'(irq_alu_bundle(prog, 35));
    for (int index = 0; index < 3; index++) void'(irq_alu_bundle(prog, 36 + index));
    if (prog.size() - 1 != setup + 9) $fatal(1, "irq_loop_shapes: second nest ends at %0d", prog.size() - 1);

    // loop end in the first delay slot of a branch back to the loop's third bundle, so the
    // loop's first bundle is the second delay slot. The branch is taken while r21 < 120,
    // well before the count runs out, so the loop leaves with no branch pending
    setup = prog.add1(enc_loop(0, 200, 8));
    void'(prog.add2(enc_movi(21, 0), enc_add(20, 20, 6)));
    void'(irq_alu_bundle(prog, 41));
    void'(irq_alu_bundle(prog, 42));
    void'(irq_alu_bundle(prog, 43));
    void'(prog.add2(enc_addi(21, 21, 1), enc_xor_(20, 20, 7)));
    void'(prog.add2(enc_cmpi(COND_LT, 1, 21, 120), enc_add(8, 8, 9)));
    inner = prog.add1(enc_sub(10, 10, 11));
    prog.put(inner, 0, with_pred(enc_br(-2), 1, 1'b0));
    void'(irq_alu_bundle(prog, 44));
    if (prog.size() - 1 != setup + 8) $fatal(1, "irq_loop_shapes: third loop ends at %0d", prog.size() - 1);
    void'(prog.add2(enc_stw(18, 17, 0), enc_stw(19, 17, 4)));
    void'(prog.add2(enc_stw(20, 17, 8), enc_stw(21, 17, 12)));
    prog.finish();
    irq_vbase[core] = irq_add_vectors(prog, sources);
    return prog;
  endfunction

  // interrupts at swept offsets while loops of every shape run; the handlers use no loop
  task automatic test_irq_loops();
    irq_setup();
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(irq_loop_shapes(core, 32'(1) << core));
      fill_data(images[core], 16, 32'h4C00 + core);
      images[core].req[3] = 1'b1;
      irq_boot_routes[core] = {4'(15 - core), 1'b1, 3'(core)};
    end
    u_mem.set_backpressure(70);
    u_mem.set_latency(1, 6);
    irq_boot(BOOT_FETCH);
    for (int core = 0; core < NUM_CORES; core++) begin
      fork
        automatic int sweep_core = core;
        begin
          bit ok;
          irq_wait_issues(sweep_core, 40, 300000, ok);
          for (int index = 0; index < 45 && ok; index++) begin
            repeat (5 + (index * 13) % 61) @(posedge clk);
            irq_pulse(sweep_core);
            irq_wait_takes(sweep_core, index + 1, 2000, $sformatf("core %0d pulse %0d", sweep_core, index), ok);
          end
        end
      join_none
    end
    wait fork;
    irq_finish_run(32'h0000_FFFF);
    for (int core = 0; core < NUM_CORES; core++)
      check(model.irq_taken[core][core] == 45, $sformatf("core %0d: the model replayed %0d takes of line %0d, expected 45",
                                                       core, model.irq_taken[core][core], core));
  endtask
