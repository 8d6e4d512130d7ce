  // random legal programs on every core, under AXI backpressure, with a boot method drawn from the seed
  task automatic test_random();
    bit ok;
    pg_rng rng;
    int method;
    rng = new(test_seed);
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_random_program generator;
      generator = new(views[core], test_seed * 1000 + core, 48 + rng.below(24));
      images[core].take(generator.generate_program(core));
      fill_data(images[core], DATA_BYTES / 4, test_seed * 77 + core);
      images[core].req[3] = 1'b1;
      note($sformatf("core %0d: %0d bundles, %0d branches, %0d loops", core, images[core].bundles.size(),
                     generator.branches_placed, generator.loops_placed));
    end
    u_mem.set_backpressure(40 + rng.below(50));
    u_mem.set_latency(1, 4 + rng.below(12));
    u_host.max_delay = rng.below(4);
    method = rng.below(3);
    boot_and_run(method, ok);
    if (ok) compare_all();
  endtask
