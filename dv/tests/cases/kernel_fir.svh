  // FIR filter y[n] = sum over k of h[k] * x[n+k], 16-bit samples and coefficients packed two
  // per word, four outputs per iteration in the four accumulators. Output j of an iteration
  // runs its taps one bundle behind output j-1, so the read-out of accumulator j shares its
  // bundle with the first tap of the next output in that accumulator. Every bundle reads one
  // window word, which is loaded 2q+1-taps to 2q-3 bundles ahead of its two reads.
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

    localparam int X_REG = 1;
    localparam int Y_REG = 2;
    localparam int COEF_REG = 3;
    localparam int COEF_BASE = 8;
    localparam int WINDOW_BASE = 28;
    localparam int OUT_BASE = 52;

    function new(int tap_count, int blocks, bit [31:0] base, int unsigned seed);
      pg_rng rng;
      int window_words;
      bit [7:0] memory_use[int];
      taps = tap_count;
      shift = 15;
      name = $sformatf("fir%0d", taps);
      ii = taps;
      unroll = 1;
      iterations = blocks;
      bound = "accumulators: four accumulates in every bundle";
      coef_addr = base;
      x_addr = base + 32'h100;
      y_addr = base + 32'h800;
      rng = new(seed);
      for (int index = 0; index < taps / 2; index++) coef_words.push_back({16'(rng.range(-20000, 20000)), 16'(rng.range(-20000, 20000))});
      for (int index = 0; index < 2 * blocks + taps / 2 + 2; index++) x_words.push_back({16'(rng.range(-32768, 32767)), 16'(rng.range(-32768, 32767))});

      // taps of output j on unit j, read-out on unit 4
      for (int j = 0; j < 4; j++) begin
        for (int k = 0; k < taps; k++) add_op(j + k, j, K_MAC, 64 * j + k);
        add_op(taps + j, 4, K_ACCRD, j);
      end

      // window loads as early as their register is free, stores as soon as the read-out is done,
      // all on unit 5
      window_words = (taps + 2) / 2 + 1;
      for (int q = 0; q < window_words; q++) begin
        int placed;
        placed = 0;
        for (int t = 2 * q + 1 - taps; t <= 2 * q - 3 && !placed; t++) begin
          int slot;
          slot = ((t % taps) + taps) % taps;
          if (!memory_use.exists(slot)) begin
            memory_use[slot] = 1;
            add_op(t, 5, K_LOAD, q);
            placed = 1;
          end
        end
        if (!placed) $fatal(1, "%s: no load slot for window word %0d", name, q);
      end
      for (int j = 0; j < 4; j++) begin
        int placed;
        placed = 0;
        for (int t = taps + j + 2; t <= 2 * taps + j && !placed; t++) begin
          if (!memory_use.exists(t % taps)) begin
            memory_use[t%taps] = 1;
            add_op(t, 5, K_STORE, j);
            placed = 1;
          end
        end
        if (!placed) $fatal(1, "%s: no store slot for output %0d", name, j);
      end
      x_pointer = add_pointer(X_REG, x_addr, 8, 6, 4);
      y_pointer = add_pointer(Y_REG, y_addr, 16, 8, 4);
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
          if (k == 0) return enc_macz(j, WINDOW_BASE + (j + k) / 2, COEF_BASE + k / 2, fn);
          return enc_mac(j, WINDOW_BASE + (j + k) / 2, COEF_BASE + k / 2, fn);
        end
        K_ACCRD: return enc_accrd(OUT_BASE + op.arg, op.arg, shift, 1, 1);
        K_LOAD:
          return enc_ldw(WINDOW_BASE + op.arg, X_REG,
                         offset(x_pointer, x_addr + 32'(8 * iteration + 4 * op.arg), abs_time));
        K_STORE:
          return enc_stw(OUT_BASE + op.arg, Y_REG,
                         offset(y_pointer, y_addr + 32'(16 * iteration + 4 * op.arg), abs_time));
        default: return pointer_op(op.arg);
      endcase
    endfunction

    function void setup(pg_kernel_builder builder);
      slot_t ops[$];
      ops.push_back(enc_movi(X_REG, int'(x_addr)));
      ops.push_back(enc_movi(Y_REG, int'(y_addr)));
      ops.push_back(enc_movi(COEF_REG, int'(coef_addr)));
      for (int index = 0; index < taps / 2; index++) ops.push_back(enc_ldw(COEF_BASE + index, COEF_REG, 4 * index));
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
