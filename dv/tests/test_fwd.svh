  localparam int FWD_ALU = 0;
  localparam int FWD_SHIFT = 1;
  localparam int FWD_MUL = 2;
  localparam int FWD_ACCRD = 3;
  localparam int FWD_LOAD = 4;

  // r1 data image, r2 store area, r3 zero, r4 to r7 operands; producers r8 up, consumers r16 up
  localparam int FWD_PRODUCED = 8;
  localparam int FWD_CONSUMED = 16;
  localparam int FWD_FALSE = 7;

  function automatic int fwd_class(int kind);
    case (kind)
      FWD_ALU: return CLASS_ALU;
      FWD_SHIFT: return CLASS_SHIFT;
      FWD_LOAD: return CLASS_MEM;
      default: return CLASS_MAC;
    endcase
  endfunction

  function automatic slot_t fwd_producer(int kind, int unit, int serial);
    int rd;
    rd = FWD_PRODUCED + unit;
    case (kind)
      FWD_ALU: return enc_addi(rd, 4, 17 * unit + serial + 1);
      FWD_SHIFT: return enc_rori(rd, 5, (unit + serial) % 31 + 1);
      FWD_MUL: return enc_mul(rd, 6, 7, (unit + serial) % 8);
      FWD_ACCRD: return enc_accrd(rd, unit % 4, (unit + serial) % 16, serial % 2 == 1, unit % 2 == 1);
      default: return enc_ldw(rd, 1, 4 * ((unit + 3 * serial) % 64));
    endcase
  endfunction

  // the consumer on each unit reads two producers, with its class turning over the sequences
  function automatic slot_t fwd_consumer(pg_core_view view, int unit, int first, int second, int serial);
    int rd;
    int choice;
    rd = FWD_CONSUMED + unit;
    choice = (serial + unit) % 4;
    if (choice == 1 && view.capable(unit, CLASS_SHIFT)) return enc_shl(rd, first, second);
    if (choice == 2 && view.capable(unit, CLASS_MAC)) return enc_mul(rd, first, second, serial % 8);
    if (choice == 3 && view.is_lsu(unit)) return enc_stw(first, 2, 4 * ((serial * 2 + unit) % 128));
    if (choice == 3 && view.capable(unit, CLASS_SHIFT)) return enc_sat(rd, first, 15);
    return enc_sub(rd, first, second);
  endfunction

  function automatic void fwd_sequence(pg_program prog, int kind, int distance, int rotation, int serial);
    pg_core_view view;
    int producers[$];
    int index;
    view = prog.view;
    for (int unit = 0; unit < NUM_UNITS; unit++) if (view.capable(unit, fwd_class(kind))) producers.push_back(unit);

    // producers on every unit that can run the class
    index = prog.new_bundle();
    foreach (producers[entry]) prog.put(index, producers[entry], fwd_producer(kind, producers[entry], serial));

    // in between, writes to the same registers that their false predicate discards
    for (int gap = 1; gap < distance; gap++) begin
      index = prog.new_bundle();
      foreach (producers[entry])
        if ((entry + gap) % 2 == 0)
          void'(prog.place(index, with_pred(enc_addi(FWD_PRODUCED + producers[entry], 3, 900 + gap), FWD_FALSE, 0)));
    end

    // consumers on every unit
    index = prog.new_bundle();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      int first;
      int second;
      first = FWD_PRODUCED + producers[(unit + rotation) % producers.size()];
      second = FWD_PRODUCED + producers[(unit + rotation + 1) % producers.size()];
      prog.put(index, unit, fwd_consumer(view, unit, first, second, serial));
    end
  endfunction

  function automatic pg_program build_fwd(int core);
    pg_program prog;
    pg_core_view view;
    int regs[$];
    bit [31:0] values[$];
    int serial;
    int lsu_low;
    int lsu_high;
    view = views[core];
    prog = new(view);
    prog.init_state();
    lsu_low = NUM_UNITS - 2;
    lsu_high = NUM_UNITS - 1;
    values = '{DATA_DST, STORE_AREA, 32'h0, 32'h1357_9BDF, 32'h8000_0F0F, 32'h0001_7FFF, 32'(32'hFFFE_8001 + core)};
    for (int r = 1; r <= 7; r++) regs.push_back(r);
    prog.load_constants(regs, values);
    void'(prog.add2(enc_accwr(0, 4), enc_cmp(COND_NE, FWD_FALSE, 3, 3)));
    void'(prog.add1(enc_accwr(1, 5)));
    void'(prog.add1(enc_accwr(2, 6)));
    void'(prog.add1(enc_accwr(3, 7)));
    prog.nops(2);

    // every class, every distance, every producer against every consumer unit
    serial = 0;
    for (int kind = FWD_ALU; kind <= FWD_LOAD; kind++)
      for (int distance = 1; distance <= 4; distance++)
        for (int rotation = 0; rotation < NUM_UNITS; rotation++) begin
          fwd_sequence(prog, kind, distance, rotation, serial);
          serial++;
        end

    // forwarded addresses into loads and stores
    for (int distance = 1; distance <= 4; distance++) begin
      void'(prog.add2(enc_addi(24, 1, 8 * distance), enc_addi(25, 2, 4 * distance + 300)));
      prog.nops(distance - 1);
      void'(prog.add2(enc_ldw(26, 24, 4), enc_stw(24, 25, -4)));
    end

    // a load's unit takes a register write in the next issue cycle, and other followers
    for (int unit = lsu_low; unit <= lsu_high; unit++) begin
      int index;
      index = prog.new_bundle();
      prog.put(index, unit, enc_ldw(24, 1, 12 + unit));
      index = prog.new_bundle();
      prog.put(index, unit, enc_addi(25, 4, unit));
      void'(prog.place(index, enc_addi(27, 24, 0)));
      index = prog.new_bundle();
      prog.put(index, unit, enc_add(28, 24, 25));
      index = prog.new_bundle();
      prog.put(index, unit, enc_ldw(29, 1, 20 + unit));
      index = prog.new_bundle();
      prog.put(index, unit, enc_ldw(30, 1, 24 + unit));
      index = prog.new_bundle();
      prog.put(index, unit, enc_stw(29, 2, 400 - 4 * unit));
      if (view.capable(unit, CLASS_MAC)) begin
        index = prog.new_bundle();
        prog.put(index, unit, enc_ldw(24, 1, 40));
        index = prog.new_bundle();
        prog.put(index, unit, enc_mul(25, 24, 30, 0));
      end
      void'(prog.add2(enc_add(27, 29, 30), enc_add(28, 24, 25)));
    end

    // write after write across latencies, then readers at distance 1 to 3
    for (int order = 0; order < 2; order++) begin
      int index;
      index = prog.new_bundle();
      prog.put(index, order == 0 ? lsu_low : lsu_high, enc_ldw(24, 1, 44));
      prog.put(index, order == 0 ? lsu_high : lsu_low, enc_ldw(25, 1, 48));
      if (view.units_with(CLASS_MAC) > 0) void'(prog.place(index, enc_mul(26, 6, 7, 1)));
      index = prog.new_bundle();
      prog.put(index, lsu_high, enc_addi(24, 4, 5));
      prog.put(index, lsu_low, enc_ldw(25, 1, 52));
      void'(prog.place(index, enc_addi(26, 5, 6)));
      void'(prog.add2(enc_add(27, 24, 25), enc_add(28, 26, 24)));
      void'(prog.add2(enc_add(29, 24, 25), enc_add(30, 26, 25)));
      void'(prog.add2(enc_add(31, 24, 26), enc_add(27, 25, 26)));
    end
    prog.finish();
    return prog;
  endfunction

  task automatic test_fwd();
    bit ok;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(build_fwd(core));
      fill_data(images[core], 256, 32'h2000 + core);
      images[core].req[3] = 1'b1;
    end
    boot_and_run(BOOT_FETCH, ok);
    if (ok) compare_all();
  endtask
