  localparam int HOST_FLAG = 'h3000;

  // waits on a flag word until the host sets it; the loaded value and the predicate
  // of the loop depend on timing and are left out of the comparison
  function automatic void wait_for_flag(pg_program prog, int base, int value_reg, int pd);
    int loop_at;
    loop_at = prog.add1(enc_ldw(value_reg, base, 0));
    void'(prog.add1(enc_cmpi(COND_EQ, pd, value_reg, 0)));
    void'(prog.add1(with_pred(enc_br(loop_at - (loop_at + 2)), pd, 0)));
    prog.nops(2);
  endfunction

  function automatic pg_program build_ecc(int core);
    pg_program prog;
    prog = new(views[core]);
    prog.init_state();
    void'(prog.add2(enc_movi(1, DATA_DST), enc_movi(2, HOST_FLAG)));
    void'(prog.add1(enc_movi(13, 'h5A + core)));
    wait_for_flag(prog, 2, 3, 1);
    void'(prog.add1(enc_ldw(10, 1, 'h00)));
    void'(prog.add1(enc_ldw(11, 1, 'h14)));
    void'(prog.add1(enc_ldw(12, 1, 'h20)));
    void'(prog.add1(enc_stb(13, 1, 'h31)));
    void'(prog.add1(enc_stb(13, 1, 'h42)));
    void'(prog.add1(enc_ldw(14, 1, 'h40)));
    void'(prog.add2(enc_add(15, 10, 11), enc_xor_(16, 12, 14)));
    prog.finish();
    return prog;
  endfunction

  task automatic flip_bits(int core, int offset, bit [38:0] flips, output bit [38:0] corrupted);
    bit [38:0] word;
    backdoor_read(core, offset, word);
    corrupted = word ^ flips;
    backdoor_write(core, offset, corrupted);
  endtask

  task automatic test_ecc();
    bit ok;
    bit [31:0] value;
    bit [1:0] resp;
    bit [38:0] corrupted;
    bit [38:0] merge_victim[NUM_CORES];
    bit [38:0] read_victim[NUM_CORES];
    bit [7:0] mask;

    // polling iterations differ from the model, so bundle counts are not compared
    compare_counts = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_ecc(core));
      fill_data(images[core], 32, 32'h4000 + core);
      images[core].req[3] = 1'b1;
      skip_regs[core][3] = 1'b1;
      skip_preds[core][1] = 1'b1;
    end
    boot_cluster(BOOT_FETCH);
    wait_boot_done(ok);
    if (!ok) return;

    // single-bit errors at 0x1000 (data bit) and 0x1014 (check bit) are read once each,
    // a double-bit error at 0x1020 is read, a byte store merges into a double-bit error at
    // 0x1030 and into a single-bit error at 0x1040
    for (int core = 0; core < NUM_CORES; core++) begin
      flip_bits(core, DATA_DST + 'h00, 39'h1 << 5, corrupted);
      flip_bits(core, DATA_DST + 'h14, 39'h1 << 33, corrupted);
      flip_bits(core, DATA_DST + 'h20, (39'h1 << 3) | (39'h1 << 17), read_victim[core]);
      model.dtcm_write32(core, DATA_DST + 'h20, read_victim[core][31:0]);
      flip_bits(core, DATA_DST + 'h30, (39'h1 << 0) | (39'h1 << 30), merge_victim[core]);
      flip_bits(core, DATA_DST + 'h40, 39'h1 << 12, corrupted);
      skip_dtcm_word[core][DATA_DST + 'h00] = 1'b1;
      skip_dtcm_word[core][DATA_DST + 'h14] = 1'b1;
      skip_dtcm_word[core][DATA_DST + 'h20] = 1'b1;
      skip_dtcm_word[core][DATA_DST + 'h30] = 1'b1;
      model.dtcm_write32(core, HOST_FLAG, 32'h1);
    end
    run_model();
    for (int core = 0; core < NUM_CORES; core++) begin
      window_write(`PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT) + HOST_FLAG, 32'h1, 4'hF, resp);
      check(resp == RESP_OKAY_CODE, $sformatf("core %0d: host window write of the flag answered %0d", core, resp));
    end
    mask = expected_tasks_ended();
    wait_tasks_ended(mask, ok);
    if (!ok) return;

    for (int core = 0; core < NUM_CORES; core++) begin
      bit [38:0] word;
      reg_read(core_reg(core, `PG_CORE_ECC_COUNT), value);
      check(value == 3, $sformatf("core %0d ECC_COUNT %0d, expected 3 corrected reads", core, value));
      reg_read(core_reg(core, `PG_CORE_ECC_ADDR), value);
      check(value == DATA_DST + 'h30, $sformatf("core %0d ECC_ADDR 0x%04h, expected 0x%04h", core, value,
                                                DATA_DST + 'h30));
      reg_read(core_reg(core, `PG_CORE_ECC_STATUS), value);
      check(value[1:0] == 2'b01, $sformatf("core %0d ECC_STATUS 0x%0h, expected uncorrectable only", core, value));
      reg_write(core_reg(core, `PG_CORE_ECC_STATUS), 32'h1);
      reg_read(core_reg(core, `PG_CORE_ECC_STATUS), value);
      check(value[0] == 1'b0, $sformatf("core %0d ECC_STATUS 0x%0h after clearing bit 0", core, value));

      // a load of the double-bit error wrote nothing back, and the merge over one wrote nothing
      backdoor_read(core, DATA_DST + 'h20, word);
      check(word == read_victim[core], $sformatf("core %0d: word 0x%04h changed under a load: 0x%010h, was 0x%010h",
                                                 core, DATA_DST + 'h20, word, read_victim[core]));
      backdoor_read(core, DATA_DST + 'h30, word);
      check(word == merge_victim[core], $sformatf("core %0d: word 0x%04h changed under a failed merge: 0x%010h, was 0x%010h",
                                                  core, DATA_DST + 'h30, word, merge_victim[core]));

      // single-bit words read corrected through the host window
      for (int offset = 'h00; offset <= 'h14; offset += 'h14) begin
        window_read(`PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT) + DATA_DST + offset, value, resp);
        check(resp == RESP_OKAY_CODE && value == model.dtcm_read32(core, DATA_DST + offset),
              $sformatf("core %0d: corrected word 0x%04h reads 0x%08h (%0d), model 0x%08h", core, DATA_DST + offset,
                        value, resp, model.dtcm_read32(core, DATA_DST + offset)));
      end
    end
    reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[4] == 1'b1, $sformatf("IRQ_STATUS 0x%02h: ECC uncorrectable event missing", value));
    compare_all();
  endtask
