  // FIR filter y[n] = sum over k of h[k] * x[n+k], 16-bit samples and coefficients packed two
  // per word, four outputs per iteration in the four accumulators. Output j of an iteration
  // runs its taps one bundle behind output j-1, so the read-out of accumulator j shares its
  // bundle with the first tap of the next output in that accumulator. Bundle t of an iteration
  // reads window word t/2.
  //
  // The read-out bundles carry no memory operation, and the other bundles carry at most one
  // memory operation or pointer update, alternating between the two load-store units. With
  // one operation of the load-store slots per bundle, a MAC of units 0 to 3 that is faulty can
  // always move onto the free load-store unit. When the window loads of an iteration do not fit
  // that way, the window is kept in a ring of taps/2 registers, two new words per iteration,
  // and the loop is unrolled over the ring.
  class pg_fir extends pg_kernel_loop;
    int taps;
    int shift;
    bit [31:0] coef_addr;
    bit [31:0] x_addr;
    bit [31:0] y_addr;
    bit [31:0] coef_words[$];
    bit [31:0] x_words[$];
    int x_pointer;
    int y_pointer;
    int window_words;
    int ring;

    // load-store slot use by phase of the body, one operation per bundle
    int memory_unit[int];
    bit memory_load[int];

    localparam int X_REG = 1;
    localparam int Y_REG = 2;
    localparam int COEF_REG = 3;
    localparam int COEF_BASE = 8;
    localparam int WINDOW_BASE = 28;
    localparam int OUT_BASE = 52;
    localparam int READOUT_UNIT = 4;

    function new(int tap_count, int blocks, bit [31:0] base, int unsigned seed);
      pg_rng rng;
      int next_unit;
      int first_load;
      taps = tap_count;
      shift = 15;
      name = $sformatf("fir%0d", taps);
      ii = taps;
      iterations = blocks;
      bound = "accumulators: four accumulates in every bundle";
      coef_addr = base;
      x_addr = base + 32'h100;
      y_addr = base + 32'h800;
      rng = new(seed);
      for (int index = 0; index < taps / 2; index++) coef_words.push_back({16'(rng.range(-20000, 20000)), 16'(rng.range(-20000, 20000))});
      for (int index = 0; index < 2 * blocks + taps / 2 + 2; index++) x_words.push_back({16'(rng.range(-32768, 32767)), 16'(rng.range(-32768, 32767))});

      // window words read by one iteration, and the ring when they do not fit beside the
      // four stores and two pointer updates in the bundles without a read-out
      window_words = (taps + 2) / 2 + 1;
      ring = (window_words + 6 > taps - 4) ? taps / 2 : 0;
      unroll = (ring > 0) ? ring / 2 : 1;

      // taps of output j on unit j, read-out on unit 4
      for (int j = 0; j < 4; j++) begin
        for (int k = 0; k < taps; k++) add_op(j + k, j, K_MAC, 64 * j + k);
        add_op(taps + j, READOUT_UNIT, K_ACCRD, j);
      end

      next_unit = 5;

      // stores first, as soon as the read-out is done, because the last store ends the schedule
      for (int j = 0; j < 4; j++) begin
        int placed;
        placed = 0;
        for (int t = taps + j + 2; t <= 2 * taps + j && !placed; t++) begin
          int unit;
          unit = memory_slot(t, 0, 0, next_unit);
          if (unit >= 0) begin
            add_op(t, unit, K_STORE, j);
            next_unit = 9 - unit;
            placed = 1;
          end
        end
        if (!placed) $fatal(1, "%s: no store slot for output %0d", name, j);
      end

      // window loads as early as their register is free and at least three bundles before the
      // first read. A ring register is free after the last read of the word ring words back.
      first_load = (ring > 0) ? ring : 0;
      for (int q = first_load; q < window_words; q++) begin
        int placed;
        int earliest;
        placed = 0;
        earliest = (ring > 0) ? 2 * (q - ring) + 1 : 2 * q + 1 - taps;
        for (int t = earliest; t <= 2 * q - 3 && !placed; t++) begin
          int unit;
          unit = memory_slot(t, 1, 0, next_unit);
          if (unit >= 0) begin
            add_op(t, unit, K_LOAD, q);
            next_unit = 9 - unit;
            placed = 1;
          end
        end
        if (!placed) $fatal(1, "%s: no load slot for window word %0d", name, q);
      end

      x_pointer = place_pointer(X_REG, x_addr, 8, next_unit);
      y_pointer = place_pointer(Y_REG, y_addr, 16, next_unit);
    endfunction

    // a free load-store unit at time t, the preferred one first; -1 when the bundle is taken.
    // A load must not precede a register write by another operation on its unit, and a
    // register write must not follow a load on its unit.
    function int memory_slot(int t, bit load, bit writes_register, int preferred);
      int phase;
      int next_phase;
      int previous_phase;
      phase = ((t % taps) + taps) % taps;
      next_phase = (phase + 1) % taps;
      previous_phase = (phase + taps - 1) % taps;
      if (phase < 4 || memory_unit.exists(phase)) return -1;
      for (int choice = 0; choice < 2; choice++) begin
        int unit;
        bit clash;
        unit = (choice == 0) ? preferred : 9 - preferred;
        clash = 0;
        if (load && unit == READOUT_UNIT && next_phase < 4) clash = 1;
        if (load && memory_unit.exists(next_phase) && memory_unit[next_phase] == unit && !memory_load[next_phase])
          clash = 1;
        if (writes_register && memory_unit.exists(previous_phase) && memory_unit[previous_phase] == unit &&
            memory_load[previous_phase])
          clash = 1;
        if (!clash) begin
          memory_unit[phase] = unit;
          memory_load[phase] = load;
          return unit;
        end
      end
      return -1;
    endfunction

    // pointer update in the first free bundle of the body
    function int place_pointer(int pointer_register, bit [31:0] base, int step, ref int next_unit);
      for (int t = 4; t < taps; t++) begin
        int unit;
        unit = memory_slot(t, 0, 1, next_unit);
        if (unit >= 0) begin
          next_unit = 9 - unit;
          return add_pointer(pointer_register, base, step, t, unit);
        end
      end
      $fatal(1, "%s: no bundle left for the update of r%0d", name, pointer_register);
      return -1;
    endfunction

    // register of window word q of an iteration
    function int window_reg(int iteration, int q);
      if (ring > 0) return WINDOW_BASE + (2 * iteration + q) % ring;
      return WINDOW_BASE + q;
    endfunction

    virtual function slot_t encode(int index, int iteration, int abs_time);
      kernel_op_t op;
      op = ops[index];
      case (op.kind)
        K_MAC: begin
          int j;
          int k;
          int fn;
          j = op.arg / 64;
          k = op.arg % 64;
          fn = (((j + k) & 1) ? MFN_HI_A : 0) | ((k & 1) ? MFN_HI_B : 0);
          if (k == 0) return enc_macz(j, window_reg(iteration, (j + k) / 2), COEF_BASE + k / 2, fn);
          return enc_mac(j, window_reg(iteration, (j + k) / 2), COEF_BASE + k / 2, fn);
        end
        K_ACCRD: return enc_accrd(OUT_BASE + op.arg, op.arg, shift, 1, 1);
        K_LOAD:
          return enc_ldw(window_reg(iteration, op.arg), X_REG,
                         offset(x_pointer, x_addr + 32'(8 * iteration + 4 * op.arg), abs_time));
        K_STORE:
          return enc_stw(OUT_BASE + op.arg, Y_REG,
                         offset(y_pointer, y_addr + 32'(16 * iteration + 4 * op.arg), abs_time));
        default: return pointer_op(op.arg);
      endcase
    endfunction

    // pointers, coefficients and the first ring words. The set-up loads go two to a bundle,
    // and each pair takes a coefficient and a window word of opposite parity, so that the two
    // sit in different banks.
    function void setup(pg_kernel_builder builder);
      slot_t ops[$];
      ops.push_back(enc_movi(X_REG, int'(x_addr)));
      ops.push_back(enc_movi(Y_REG, int'(y_addr)));
      ops.push_back(enc_movi(COEF_REG, int'(coef_addr)));
      for (int index = 0; index < taps / 2; index++) begin
        int word;
        word = index ^ 1;
        if (ring == 0) begin
          ops.push_back(enc_ldw(COEF_BASE + index, COEF_REG, 4 * index));
        end else if (index % 2 == 0) begin
          ops.push_back(enc_ldw(COEF_BASE + index, COEF_REG, 4 * index));
          if (word < ring) ops.push_back(enc_ldw(WINDOW_BASE + word, X_REG, 4 * word));
        end else begin
          if (word < ring) ops.push_back(enc_ldw(WINDOW_BASE + word, X_REG, 4 * word));
          ops.push_back(enc_ldw(COEF_BASE + index, COEF_REG, 4 * index));
        end
      end
      builder.setup_ops(ops);
    endfunction

    function void image(pg_task_image image, bit [31:0] data_base);
      foreach (coef_words[index]) put_word(image, data_base, coef_addr + 32'(4 * index), coef_words[index]);
      foreach (x_words[index]) put_word(image, data_base, x_addr + 32'(4 * index), x_words[index]);
    endfunction

    function int outputs();
      return 4 * iterations;
    endfunction

    function bit [31:0] output_addr(int n);
      return y_addr + 32'(4 * n);
    endfunction

    // straight sum of products over the unpacked samples
    function bit [31:0] expected(int n);
      longint sum;
      sum = 0;
      for (int k = 0; k < taps; k++)
        sum += longint'(sample16(coef_words[k/2], k[0])) * longint'(sample16(x_words[(n+k)/2], (n + k) % 2 == 1));
      return 32'(readout(sum, shift));
    endfunction
  endclass
