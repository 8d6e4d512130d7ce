  // random programs under random repairable fault sets, compared with the fault-free model;
  // odd seeds run reroute-and-split, even seeds delay-only
  task automatic test_fault_random();
    bit ok;
    pg_rng rng;
    int method;
    bit delay_only;
    rng = new(test_seed * 7919 + 17);
    delay_only = (test_seed % 2) == 0;
    one_task_per_core();
    fault_sets_empty(delay_only);
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_random_program generator;
      generator = new(views[core], test_seed * 1000 + 500 + core, 40 + rng.below(16));
      generator.register_pool = rng.percent(70) ? NUM_UNITS + rng.below(6) : 0;
      generator.narrow_memory = rng.percent(50);
      images[core].take(generator.generate_program(core));
      fill_data(images[core], DATA_BYTES / 4, test_seed * 91 + core);
      images[core].req[3] = 1'b1;

      // one core in five keeps an empty map, the others get one to four faults
      if (!rng.percent(20)) fault_sets[core].add_random(rng, 1 + rng.below(4), images[core].req);
      note($sformatf("core %0d: %0d bundles, %0d branches, %0d loops, register pool %0d, %s memory", core,
                     images[core].bundles.size(), generator.branches_placed, generator.loops_placed,
                     generator.register_pool, generator.narrow_memory ? "narrow" : "wide"));
    end
    u_mem.set_backpressure(20 + rng.below(50));
    u_mem.set_latency(1, 2 + rng.below(10));
    u_host.max_delay = rng.below(3);

    // the map is written between reset and the boot start, so boot goes through the host
    method = rng.percent(50) ? BOOT_FETCH : BOOT_REGISTERS;
    boot_and_run(method, ok);
    if (ok) compare_all();
  endtask
