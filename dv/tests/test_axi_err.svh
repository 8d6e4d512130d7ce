  localparam int AXI_ERR_PROGRAM = 0;
  localparam int AXI_ERR_DATA = 1;
  localparam int AXI_ERR_ONCE = 2;
  localparam int AXI_ERR_TABLE = 3;

  function automatic pg_program build_axi_err(int core);
    pg_program prog;
    prog = new(views[core]);
    prog.init_state();
    void'(prog.add2(enc_movi(1, 40 + core), enc_movi(2, DATA_DST)));
    prog.load_constant(3, SCRATCH_AREA + SCRATCH_STRIDE * core);
    void'(prog.add2(enc_ldw(4, 2, 8), enc_mfsr(6, SR_TASK_ID)));
    void'(prog.add1(enc_add(5, 4, 1)));
    void'(prog.add2(enc_stw(5, 3, 0), enc_stw(6, 2, 'h100)));
    prog.nops(40);
    prog.finish();
    return prog;
  endfunction

  // a failed load makes its core self-repair failed and its task is rebound: with the error
  // still there the task ends unassigned and boot reports ERROR, and with an error that
  // answers once the task runs on the spare core. an error on the task table ends boot at once
  task automatic test_axi_err();
    int phases[$];
    phases = '{AXI_ERR_PROGRAM, AXI_ERR_DATA, AXI_ERR_TABLE};
    if (NUM_CORES > 1) phases.push_back(AXI_ERR_ONCE);
    foreach (phases[entry]) begin
      int phase;
      int tasks;
      int spare;
      bit ok;
      bit [31:0] status;
      bit [31:0] value;
      bit [31:0] error_addr;
      bit [1:0] error_resp;
      phase = phases[entry];

      setup_environment();
      u_mem.clear_memory();
      u_mem.clear_error_lines();
      skip_ext_line.delete();
      tasks = (phase == AXI_ERR_ONCE) ? NUM_CORES - 1 : (phase == AXI_ERR_TABLE ? NUM_CORES : 1);
      spare = NUM_CORES - 1;
      images.delete();
      for (int task_index = 0; task_index < tasks; task_index++) begin
        pg_task_image image;
        image = new(task_index);
        image.take(build_axi_err(task_index));
        fill_data(image, 64, 32'h5000 + task_index + 16 * phase);
        image.req[3] = 1'b1;
        images.push_back(image);
      end

      case (phase)
        AXI_ERR_PROGRAM: begin
          error_addr = PROG_AREA + 32 * 24 + 16;
          error_resp = RESP_SLVERR_CODE;
        end
        AXI_ERR_DATA: begin
          error_addr = DATA_AREA + 'h60;
          error_resp = RESP_DECERR_CODE;
        end
        AXI_ERR_ONCE: begin
          error_addr = PROG_AREA + 32 * 20;
          error_resp = RESP_SLVERR_CODE;
        end
        default: begin
          error_addr = TABLE_ADDR + 16;
          error_resp = RESP_DECERR_CODE;
        end
      endcase
      note($sformatf("phase %0d: response %0d at 0x%08h, %0d tasks", phase, error_resp, error_addr, tasks));
      if (phase == AXI_ERR_ONCE) begin
        // the model boots the task where the specification's rebinding puts it
        u_mem.set_error_line_once(error_addr, error_resp);
        model.set_remap(0, spare);
        images[0].core = spare;
      end else begin
        u_mem.set_error_line(error_addr, error_resp);
        model.ext_error_addr(error_addr, int'(error_resp));
        skip_ext_line[error_addr[31:4]] = 1'b1;
      end

      boot_cluster(phase == AXI_ERR_DATA ? BOOT_REGISTERS : BOOT_STRAP);
      run_model();
      if (phase == AXI_ERR_ONCE) begin
        bit [7:0] mask;
        check(!model.boot_error && model.task_released[0], "model: the rebound task did not start");
        wait_boot_done(ok);
        if (!ok) continue;
        mask = expected_tasks_ended();
        wait_tasks_ended(mask, ok);
        if (!ok) continue;
        reg_read(`PG_REG_REMAP_BASE, value);
        check(value[2:0] == 3'(spare), $sformatf("REMAP_0 is %0d, expected the spare core %0d", value[2:0], spare));
        reg_read(xfer_reg(0, `PG_XFER_STATUS), value);
        check(value[2] == 1'b1 && value[5:4] == error_resp,
              $sformatf("core 0 transfer STATUS 0x%02h, expected ERROR with code %0d", value, error_resp));
        reg_read(xfer_reg(0, `PG_XFER_ERR_ADDR), value);
        check(value[31:4] == error_addr[31:4], $sformatf("core 0 transfer ERR_ADDR 0x%08h, expected the line 0x%08h",
                                                         value, error_addr));
        reg_read(core_reg(0, `PG_CORE_STATE), value);
        check(value[3:0] == `PG_ST_REPAIR_FAILED && value[5],
              $sformatf("core 0 STATE 0x%02h, expected halted in self-repair failed", value));
        failed_cores[0] = 1'b1;
        compare_destinations();
        compare_axi_writes();
        compare_ext_memory();
        for (int core = 1; core < NUM_CORES; core++) compare_dtcm(core);
        compare_core_registers();
        continue;
      end

      check(model.boot_error, "model: the error did not fail the boot");
      wait_status(32'h4, 300000, "boot error", ok, status);
      if (!ok) continue;
      if (phase != AXI_ERR_TABLE) wait_status(32'h2, 300000, "boot done", ok, status);
      reg_read(`PG_REG_STATUS, status);
      check(status[2] == 1'b1 && status[0] == 1'b0 && status[15:8] == 8'h0,
            $sformatf("STATUS 0x%08h, expected ERROR, not BUSY, no task ended", status));
      reg_read(`PG_REG_IRQ_STATUS, value);
      check(value[1] == 1'b1 && value[2] == 1'b0, $sformatf("IRQ_STATUS 0x%02h, expected boot error only", value));
      if (phase != AXI_ERR_TABLE) begin
        reg_read(32'h240, value);
        check(value[4] == 1'b1, $sformatf("TASK_STATE_0 0x%02h, expected UNASSIGNED", value));
        reg_read(xfer_reg(0, `PG_XFER_STATUS), value);
        check(value[2] == 1'b1 && value[5:4] == error_resp,
              $sformatf("core 0 transfer STATUS 0x%02h, expected ERROR with code %0d", value, error_resp));
        reg_read(xfer_reg(0, `PG_XFER_ERR_ADDR), value);
        check(value[31:4] == error_addr[31:4], $sformatf("core 0 transfer ERR_ADDR 0x%08h, expected the line 0x%08h",
                                                         value, error_addr));
        failed_cores[0] = 1'b1;
      end else begin
        for (int core = 0; core < NUM_CORES; core++) stopped_cores[core] = 1'b1;
      end

      // no core runs; other cores may hold partial images from rebinding attempts, so data TCMs are not compared
      compare_destinations();
      compare_axi_writes();
      compare_ext_memory();
      compare_core_registers();
    end
  endtask
