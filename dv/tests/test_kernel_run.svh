  import pg_kernel_pkg::*;

  // DCT, FIR and FFT kernels of dv/tests/cases on every core of the default build, each core
  // with data of its own. Results are checked against the model and against the kernel's
  // arithmetic computed in the testbench, and the schedule must run without a wait.
  pg_kernel_case kernel_cases[NUM_CORES];

  typedef struct {
    bit [31:0] cycles;
    bit [31:0] bundles;
    bit [31:0] interlock;
    bit [31:0] hold_bank;
    bit [31:0] hold_merge;
  } kernel_counts_t;

  function automatic bit kernel_build_fits();
    if (NUM_UNITS == 6 && UNIT_OPS == '0) return 1;
    fail($sformatf("the kernels are scheduled for the default build of six units, not %0d units with unit_ops 'h%0h",
                   NUM_UNITS, UNIT_OPS));
    return 0;
  endfunction

  function automatic void kernel_images(string kernel);
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      kernel_cases[core] = new(kernel, views[core], DATA_DST, 32'h4B00 + 32'(core));
      kernel_cases[core].image(images[core], DATA_DST);
    end
  endfunction

  // the data TCM of the cluster and of the model against the independent results
  task automatic kernel_check_outputs(int core);
    pg_kernel_case kernel;
    int wrong_model;
    int wrong_cluster;
    kernel = kernel_cases[core];
    wrong_model = 0;
    wrong_cluster = 0;
    for (int n = 0; n < kernel.outputs(); n++) begin
      bit [31:0] address;
      bit [31:0] value;
      logic [38:0] word;
      address = kernel.output_addr(n);
      value = kernel.expected(n);
      backdoor_read(core, int'(address), word);
      if (model.dtcm_read32(core, int'(address)) !== value) begin
        if (wrong_model < 4)
          fail($sformatf("%s core %0d output %0d at 0x%04h: model 0x%08h, computed 0x%08h", kernel.kind, core, n,
                         address, model.dtcm_read32(core, int'(address)), value));
        wrong_model++;
      end
      if (word[31:0] !== value) begin
        if (wrong_cluster < 4)
          fail($sformatf("%s core %0d output %0d at 0x%04h: cluster 0x%08h, computed 0x%08h", kernel.kind, core, n,
                         address, word[31:0], value));
        wrong_cluster++;
      end
    end
    check(wrong_model == 0 && wrong_cluster == 0,
          $sformatf("%s core %0d: %0d outputs, %0d differ in the model and %0d in the cluster", kernel.kind, core,
                    kernel.outputs(), wrong_model, wrong_cluster));
  endtask

  task automatic kernel_read_counts(int core, output kernel_counts_t counts);
    reg_read(core_reg(core, `PG_CORE_CYCLES), counts.cycles);
    reg_read(core_reg(core, `PG_CORE_BUNDLES), counts.bundles);
    reg_read(core_reg(core, `PG_CORE_INTERLOCK), counts.interlock);
    reg_read(core_reg(core, `PG_CORE_HOLD_BANK), counts.hold_bank);
    reg_read(core_reg(core, `PG_CORE_HOLD_MERGE), counts.hold_merge);
  endtask

  // fault-free run: every core runs the kernel at its scheduled rate
  task automatic run_kernel(string kernel);
    bit ok;
    int waits;
    kernel_counts_t counts[NUM_CORES];
    if (!kernel_build_fits()) return;
    kernel_images(kernel);
    kernel_cases[0].prog.print(kernel);
    $write("%s", kernel_cases[0].loop_summary(NUM_UNITS));
    waits = static_waits(kernel_cases[0].prog);
    check(waits == 0, $sformatf("%s: the schedule waits %0d cycles by the latencies of the instruction set", kernel,
                                waits));
    boot_and_run(BOOT_FETCH, ok);
    if (!ok) return;
    compare_all();
    for (int core = 0; core < NUM_CORES; core++) begin
      kernel_check_outputs(core);
      kernel_read_counts(core, counts[core]);
      check(counts[core].interlock == 0 && counts[core].hold_bank == 0 && counts[core].hold_merge == 0,
            $sformatf("%s core %0d: INTERLOCK %0d, HOLD_BANK %0d, HOLD_MERGE %0d, expected none", kernel, core,
                      counts[core].interlock, counts[core].hold_bank, counts[core].hold_merge));
      check(counts[core].cycles == counts[0].cycles,
            $sformatf("%s core %0d: CYCLES %0d, core 0 %0d", kernel, core, counts[core].cycles, counts[0].cycles));
    end
    $display("kernel %s: CYCLES %0d, BUNDLES %0d (model %0d), program %0d bundles", kernel, counts[0].cycles,
             counts[0].bundles, model.bundles_executed[0], kernel_cases[0].prog.size());
  endtask

  task automatic test_kernel_fir16();
    run_kernel("fir16");
  endtask

  task automatic test_kernel_fir32();
    run_kernel("fir32");
  endtask

  task automatic test_kernel_fft();
    run_kernel("fft");
  endtask

  task automatic test_kernel_dct();
    run_kernel("dct");
  endtask
