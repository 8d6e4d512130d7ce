  // two operations in one new bundle, on the two load-store slots in the given order
  function automatic int add_lsu_pair(pg_program prog, slot_t low_slot, slot_t high_slot);
    int index;
    index = prog.new_bundle();
    prog.put(index, NUM_UNITS - 2, low_slot);
    prog.put(index, NUM_UNITS - 1, high_slot);
    return index;
  endfunction

  function automatic pg_program build_isa_mem(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int load_ops[$];
    prog = new(views[core]);
    prog.init_state();
    destinations_from(12);

    // r1 data image, r2 store area, r3 external scratch, r4 to r7 store values, r8 to r11 spare
    values = '{DATA_DST, STORE_AREA, SCRATCH_AREA + SCRATCH_STRIDE * core, 32'h8123_45F6, 32'h0000_A5B4,
               32'h7F00_00C3, 32'(32'hDEAD_BEEF + core), DATA_DST + 'h40, STORE_AREA + 'h100, 32'h0, 32'h0};
    for (int r = 1; r <= 11; r++) regs.push_back(r);
    prog.load_constants(regs, values);
    prog.seal();

    // loads of every size at every byte offset, positive and negative offsets
    load_ops = '{MEM_LDW, MEM_LDH, MEM_LDHU, MEM_LDB, MEM_LDBU};
    foreach (load_ops[index])
      for (int offset = 0; offset < 8; offset++) begin
        void'(prog.pack(enc_imm10(CLASS_MEM, load_ops[index], destination(), 1, offset + 4 * index)));
        void'(prog.pack(enc_imm10(CLASS_MEM, load_ops[index], destination(), 8, -offset - 1)));
      end

    // stores of every size at every offset, each read back at growing distance
    prog.seal();
    for (int offset = 0; offset < 4; offset++) begin
      void'(prog.add1(enc_stw(4 + offset, 2, 4 * offset)));
      void'(prog.add1(enc_sth(4 + offset, 2, 16 + 2 * offset)));
      void'(prog.add1(enc_stb(4 + offset, 2, 32 + offset)));
      void'(prog.add1(enc_stb(5 + offset % 3, 2, 48 + 5 * offset)));
      prog.nops(offset);
      void'(prog.add1(enc_ldw(destination(), 2, 4 * offset)));
      void'(prog.add1(enc_ldw(destination(), 2, 16 + 4 * (offset / 2))));
      void'(prog.add1(enc_ldh(destination(), 2, 32 + 2 * (offset / 2))));
      void'(prog.add1(enc_ldbu(destination(), 2, 48 + 5 * offset)));
    end

    // sub-word stores to one word in one bundle, then loads of it at distance 1 to 4
    for (int distance = 1; distance <= 4; distance++) begin
      int word;
      word = 64 + 16 * distance;
      void'(add_lsu_pair(prog, enc_stb(4, 2, word), enc_stb(5, 2, word + 1)));
      prog.nops(distance - 1);
      void'(prog.add1(enc_ldw(destination(), 2, word)));
      void'(add_lsu_pair(prog, enc_sth(6, 2, word + 4), enc_stb(7, 2, word + 5)));
      prog.nops(distance - 1);
      void'(prog.add1(enc_ldw(destination(), 2, word + 4)));
    end

    // overlapping stores in one bundle: the higher slot wins, whatever the size
    void'(add_lsu_pair(prog, enc_stb(4, 2, 160), enc_stb(5, 2, 160)));
    void'(add_lsu_pair(prog, enc_stw(6, 2, 164), enc_stb(7, 2, 165)));
    void'(add_lsu_pair(prog, enc_stb(4, 2, 170), enc_sth(5, 2, 170)));
    void'(add_lsu_pair(prog, enc_sth(6, 2, 176), enc_stw(7, 2, 176)));
    void'(add_lsu_pair(prog, enc_ldw(destination(), 2, 160), enc_ldw(destination(), 2, 164)));
    void'(add_lsu_pair(prog, enc_ldw(destination(), 2, 168), enc_ldw(destination(), 2, 176)));

    // a load sees memory as it was before its own bundle's store, in either slot order
    void'(add_lsu_pair(prog, enc_stw(4, 2, 192), enc_ldw(destination(), 2, 192)));
    void'(add_lsu_pair(prog, enc_ldw(destination(), 2, 192), enc_stb(5, 2, 193)));
    void'(prog.add1(enc_ldw(destination(), 2, 192)));

    // external memory: every size, reads of what the test and the program put there
    prog.seal();
    for (int offset = 0; offset < 4; offset++) begin
      void'(prog.add1(enc_stb(4 + offset, 3, offset)));
      void'(prog.add1(enc_sth(4 + offset, 3, 16 + 2 * offset)));
    end
    void'(prog.add1(enc_stw(7, 3, 32)));
    void'(add_lsu_pair(prog, enc_stw(4, 3, 48), enc_stw(5, 3, 52)));
    foreach (load_ops[index]) void'(prog.add1(enc_imm10(CLASS_MEM, load_ops[index], destination(), 3, 2 * index + 1)));
    void'(prog.add1(enc_ldw(destination(), 3, 256)));
    void'(prog.add1(enc_ldb(destination(), 3, 263)));
    void'(prog.add1(enc_ldw(destination(), 3, 32)));

    // predicated stores, one skipped
    void'(prog.add1(enc_cmp(COND_EQ, 1, 1, 1)));
    void'(add_lsu_pair(prog, with_pred(enc_stw(4, 2, 208), 1, 0), with_pred(enc_stw(5, 2, 212), 1, 1)));
    void'(prog.add1(enc_ldw(destination(), 2, 212)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_isa_mem();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_isa_mem(core));
      fill_data(images[core], 64, 32'h1000 + core);
      images[core].req[3] = 1'b1;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      ext_write32(SCRATCH_AREA + SCRATCH_STRIDE * core + 256, 32'hCAFE_0000 + core);
      ext_write32(SCRATCH_AREA + SCRATCH_STRIDE * core + 260, 32'h8070_6050);
    end
    boot_and_run(BOOT_FETCH, ok);
    if (ok) compare_all();
  endtask
