  // both load-store ports on one bank (address bits 3:2), then bundles that use the results
  function automatic pg_program build_bank(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    prog = new(views[core]);
    prog.init_state();
    values = '{DATA_DST, STORE_AREA, 32'h1111_2222, 32'(32'h9ABC_DEF0 + core)};
    for (int r = 1; r <= 4; r++) regs.push_back(r);
    prog.load_constants(regs, values);
    prog.nops(1);

    for (int bank = 0; bank < 4; bank++)
      for (int distance = 1; distance <= 3; distance++) begin
        int word_a;
        int word_b;
        word_a = 4 * bank + 16 * distance;
        word_b = 4 * bank + 16 * (distance + 5);
        prog.mark($sformatf("bank %0d, distance %0d", bank, distance));

        // two loads
        void'(add_lsu_pair(prog, enc_ldw(10, 1, word_a), enc_ldw(11, 1, word_b)));
        prog.nops(distance - 1);
        void'(prog.add2(enc_add(12, 10, 11), enc_sub(13, 11, 10)));

        // load and store, in both slot orders
        void'(add_lsu_pair(prog, enc_ldw(14, 1, word_a + 64), enc_stw(12, 2, word_a)));
        void'(add_lsu_pair(prog, enc_stw(13, 2, word_b), enc_ldw(15, 1, word_b + 64)));
        prog.nops(distance - 1);
        void'(add_lsu_pair(prog, enc_ldw(16, 2, word_a), enc_ldw(17, 2, word_b)));
        prog.nops(distance - 1);
        void'(prog.add2(enc_add(18, 14, 16), enc_add(19, 15, 17)));

        // two stores, then both words back
        void'(add_lsu_pair(prog, enc_stw(3, 2, word_a + 128), enc_stw(4, 2, word_b + 128)));
        prog.nops(distance - 1);
        void'(add_lsu_pair(prog, enc_ldw(20, 2, word_a + 128), enc_ldw(21, 2, word_b + 128)));

        // one word from both ports, and sub-word stores to two words of one bank
        void'(add_lsu_pair(prog, enc_ldh(22, 1, word_a + 2), enc_ldbu(23, 1, word_a + 1)));
        void'(add_lsu_pair(prog, enc_stb(22, 2, word_a + 256 + 3), enc_sth(23, 2, word_b + 256)));
        prog.nops(distance - 1);
        void'(add_lsu_pair(prog, enc_ldw(24, 2, word_a + 256), enc_ldw(25, 2, word_b + 256)));
        void'(prog.add2(enc_xor_(26, 24, 25), enc_add(27, 20, 21)));
      end
    prog.finish();
    return prog;
  endfunction

  task automatic test_bank();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_bank(core));
      fill_data(images[core], 64, 32'h3000 + core);
      images[core].req[3] = 1'b1;
    end
    boot_and_run(BOOT_FETCH, ok);
    if (ok) compare_all();
  endtask
