  localparam int REGS_ARBITRATION_LOOPS = 400;
  localparam int unsigned REGS_ARBITRATION_DELAYS[6] = '{0, 1, 2, 3, 5, 9};

  // core 0 loads ID and CONFIG through the crossbar in a counted loop and sums them
  function automatic pg_program build_regs_arbitration();
    pg_program prog;
    prog = new(views[0]);
    prog.init_state();
    prog.load_constant(1, `PG_ADDR_CSR_BASE);
    void'(prog.add1(enc_loop(0, REGS_ARBITRATION_LOOPS, 6)));
    prog.nops(2);
    void'(prog.add1(enc_ldw(4, 1, `PG_REG_ID)));
    void'(prog.add1(enc_add(5, 5, 4)));
    void'(prog.add1(enc_ldw(6, 1, `PG_REG_CONFIG)));
    void'(prog.add1(enc_add(7, 7, 6)));
    prog.finish();
    return prog;
  endfunction

  // the host reads the register block back to back while core 0 runs its loop, so host and bus
  // requests meet at the register block at every phase of the two access streams
  task automatic test_regs_arbitration();
    bit ok;
    bit [31:0] value;
    bit [31:0] config_value;
    int unsigned delay;
    int reads;
    longint unsigned start;

    images.delete();
    begin
      pg_task_image image;
      image = new(0);
      image.take(build_regs_arbitration());
      images.push_back(image);
    end
    boot_cluster(BOOT_STRAP);
    run_model();
    wait_boot_done(ok);
    if (!ok) return;

    reg_read(`PG_REG_STATUS, value);
    check(value[8] == 1'b0, $sformatf("task 0 ended before the host reads started, STATUS 0x%08h", value));
    config_value = {8'h00, 8'(IRQ_LINES), 8'(NUM_REGS), 4'(NUM_UNITS), 4'(NUM_CORES)};
    delay = u_host.max_delay;
    reads = 0;
    start = pg_tb_pkg::cycle;
    while (!value[8] && pg_tb_pkg::cycle - start < 100000) begin
      // the host's random waits are bounded by 0 to 9 cycles in turn, so its period moves against the loop's
      u_host.max_delay = REGS_ARBITRATION_DELAYS[(reads / 24) % 6];
      reg_read(`PG_REG_ID, value);
      check(value == `PG_ID_VALUE, $sformatf("host read of ID gave 0x%08h", value));
      reg_read(`PG_REG_CONFIG, value);
      check((value & 32'h00FF_FFFF) == config_value, $sformatf("host read of CONFIG gave 0x%08h", value));
      reg_read(`PG_REG_UNIT_OPS, value);
      check(value == model.unit_ops_word(0), $sformatf("host read of UNIT_OPS_0 gave 0x%08h", value));
      reg_read(`PG_REG_STATUS, value);
      reads += 4;
    end
    u_host.max_delay = delay;
    check(value[8], $sformatf("task 0 did not end, STATUS 0x%08h", value));
    check(reads >= 200, $sformatf("%0d host reads while core 0 ran, expected at least 200", reads));
    note($sformatf("%0d host reads while core 0 ran", reads));
    compare_all();
  endtask
