  // a counted loop of random bundles with branches in slot 0, the vectors of the given
  // sources after it; the handler registers stay out of the random operations
  function automatic pg_program irq_random_loop(int core, int unsigned seed, int body, int count,
                                                bit [31:0] sources);
    pg_random_program generator;
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int first;
    int last;
    generator = new(views[core], seed, body);
    generator.register_pool = IRQ_FIRST_FREE - 4;
    generator.control_ops = 0;
    prog = generator.prog;
    irq_program_start(prog);
    regs = '{0, 1, 2};
    values = '{DATA_DST, STORE_AREA, SCRATCH_AREA + SCRATCH_STRIDE * core};
    for (int r = 4; r < IRQ_FIRST_FREE; r += 3) begin
      regs.push_back(r);
      values.push_back(generator.rng.next());
    end
    prog.load_constants(regs, values);

    // loop set-up, the two bundles that run once, then the body
    void'(prog.add1(enc_loop(0, count, body + 2)));
    generator.random_bundle(0, body + 2);
    generator.random_bundle(0, body + 1);
    first = prog.size();
    for (int index = 0; index < body; index++) generator.random_bundle(0, body - index);
    last = prog.size() - 1;

    // forward branches that stay inside the body, some of them predicated
    for (int index = first; index + 3 <= last; index++) begin
      if (generator.rng.percent(30)) begin
        slot_t branch;
        branch = enc_br(generator.rng.range(3, last - index));
        if (generator.rng.percent(30)) branch = with_pred(branch, generator.rng.range(1, 7), generator.rng.percent(50));
        prog.put(index, 0, branch);
      end
    end
    prog.finish();
    irq_vbase[core] = irq_add_vectors(prog, sources);
    return prog;
  endfunction

  // pulses on one line at offsets swept over a range, each waited for before the next
  task automatic irq_sweep(int core, int line, int pulses, int first_offset, output bit ok);
    irq_wait_issues(core, 60, 300000, ok);
    if (!ok) return;
    for (int index = 0; index < pulses; index++) begin
      repeat (first_offset + (index * 7) % 31) @(posedge clk);
      irq_pulse(line);
      irq_wait_takes(line, irq_edges[line] - irq_merged[line], 4000,
                     $sformatf("core %0d pulse %0d", core, index), ok);
      if (!ok) return;
    end
  endtask

  // interrupts aimed at split bundles and delay slots under random repairable faults, in
  // both router modes: one line per core, the mode of each core swapped in the second round
  task automatic test_irq_precise();
    for (int round = 0; round < 2; round++) begin
      pg_rng rng;
      bit sweeps_ok[NUM_CORES];
      irq_setup();
      rng = new(test_seed * 4099 + 31 * round + 5);
      one_task_per_core();
      fault_sets_empty(0);
      for (int core = 0; core < NUM_CORES; core++) begin
        router_delay_only[core] = ((core + round) % 2) == 1;
        images[core].take(irq_random_loop(core, test_seed * 1000 + 700 + 10 * round + core, 14 + rng.below(6),
                                          150, 32'(1) << core));
        fill_data(images[core], DATA_BYTES / 4, test_seed * 53 + core + round);
        images[core].req[3] = 1'b1;
        fault_sets[core].add_random(rng, 1 + rng.below(3), images[core].req);
        irq_boot_routes[core] = {4'(1 + core), 1'b1, 3'(core)};
        note($sformatf("round %0d core %0d: %0d bundles, %s, faults %s", round, core, images[core].bundles.size(),
                       router_delay_only[core] ? "delay only" : "reroute and split", fault_sets[core].describe()));
      end
      u_mem.set_backpressure(40 + rng.below(50));
      u_mem.set_latency(1, 2 + rng.below(8));
      u_host.max_delay = rng.below(3);
      irq_boot(rng.percent(50) ? BOOT_FETCH : BOOT_REGISTERS);

      for (int core = 0; core < NUM_CORES; core++) begin
        fork
          automatic int sweep_core = core;
          begin
            bit ok;
            irq_sweep(sweep_core, sweep_core, 31, 2 + round, ok);
            sweeps_ok[sweep_core] = ok;
          end
        join_none
      end
      wait fork;
      irq_finish_run(32'h0000_FFFF);
      for (int core = 0; core < NUM_CORES; core++)
        check(irq_takes_by_core[core][core] == 31 && model.irq_taken[core][core] == 31,
              $sformatf("core %0d took line %0d %0d times, the model replayed %0d, expected 31", core, core,
                        irq_takes_by_core[core][core], model.irq_taken[core][core]));
    end
  endtask
