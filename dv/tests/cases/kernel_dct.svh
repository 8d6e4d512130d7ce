  // One pass of the 8-point integer DCT (the matrix of dct8_matrix) over rows of eight words,
  // by even-odd decomposition: e = x[n] + x[7-n], o = x[n] - x[7-n], then ee and eo, and the
  // outputs as multiply-accumulate chains read out with a rounding shift. A row is read from
  // in + 32*i and output k is written to out + 4*(rows*k + i), so a second pass over the
  // written rows transforms the columns. One row every eleven bundles, bounded by the slots
  // (63 operations in 66 slots). Accumulator c first sums an odd output, then an even one.
  class pg_dct_pass extends pg_kernel_loop;
    int rows;
    int shift;
    bit [31:0] in_addr;
    bit [31:0] out_addr;
    int in_pointer;
    int low_pointer;
    int high_pointer;

    localparam int IN_REG = 1;
    localparam int LOW_REG = 2;
    localparam int HIGH_REG = 3;
    localparam int X_BASE = 8;
    localparam int E_BASE = 16;
    localparam int O_BASE = 20;
    localparam int EE0 = 24;
    localparam int EE1 = 25;
    localparam int EO0 = 26;
    localparam int EO1 = 27;
    localparam int Y_BASE = 28;
    localparam int Y2_BASE = 48;
    localparam int C64 = 40;
    localparam int C83 = 41;
    localparam int C36 = 42;
    localparam int C89 = 43;
    localparam int C75 = 44;
    localparam int C50 = 45;
    localparam int C18 = 46;

    // butterfly operations
    localparam int BF_E0 = 0;
    localparam int BF_O0 = 1;
    localparam int BF_E1 = 2;
    localparam int BF_O1 = 3;
    localparam int BF_E2 = 4;
    localparam int BF_O2 = 5;
    localparam int BF_E3 = 6;
    localparam int BF_O3 = 7;
    localparam int BF_EE0 = 8;
    localparam int BF_EO0 = 9;
    localparam int BF_EE1 = 10;
    localparam int BF_EO1 = 11;

    // multiply-accumulate terms: accumulator, operation, operand and coefficient registers
    int term_acc[$];
    int term_op[$];
    int term_operand[$];
    int term_coef[$];

    function void term(int t, int unit, int acc, int op, int operand, int coef);
      add_op(t, unit, K_MAC, term_acc.size());
      term_acc.push_back(acc);
      term_op.push_back(op);
      term_operand.push_back(operand);
      term_coef.push_back(coef);
    endfunction

    function new(string pass_name, int count, bit [31:0] source, bit [31:0] destination, int readout_shift);
      name = pass_name;
      rows = count;
      shift = readout_shift;
      in_addr = source;
      out_addr = destination;
      ii = 11;
      unroll = 2;
      iterations = count;
      bound = "issue slots: 63 operations in 66 slots";

      // loads
      add_op(0, 4, K_LOAD, 0);
      add_op(0, 5, K_LOAD, 7);
      add_op(1, 4, K_LOAD, 3);
      add_op(1, 5, K_LOAD, 4);
      add_op(2, 4, K_LOAD, 1);
      add_op(2, 5, K_LOAD, 6);
      add_op(3, 4, K_LOAD, 2);
      add_op(-1, 5, K_LOAD, 5);

      // butterflies
      add_op(3, 0, K_ALU, BF_E0);
      add_op(3, 1, K_ALU, BF_O0);
      add_op(4, 3, K_ALU, BF_E3);
      add_op(4, 5, K_ALU, BF_O3);
      add_op(5, 2, K_ALU, BF_E1);
      add_op(5, 3, K_ALU, BF_O1);
      add_op(6, 3, K_ALU, BF_E2);
      add_op(6, 5, K_ALU, BF_O2);
      add_op(7, 2, K_ALU, BF_EE0);
      add_op(7, 3, K_ALU, BF_EO0);
      add_op(8, 4, K_ALU, BF_EE1);
      add_op(8, 5, K_ALU, BF_EO1);

      // a0: y1 = 89 o0 + 75 o1 + 50 o2 + 18 o3, then y0 = 64 ee0 + 64 ee1
      term(4, 0, 0, MAC_MACZ, O_BASE + 0, C89);
      term(5, 0, 0, MAC_MAC, O_BASE + 3, C18);
      term(6, 0, 0, MAC_MAC, O_BASE + 1, C75);
      term(7, 0, 0, MAC_MAC, O_BASE + 2, C50);
      add_op(8, 0, K_ACCRD, 1 * 4 + 0);
      term(8, 1, 0, MAC_MACZ, EE0, C64);
      term(9, 0, 0, MAC_MAC, EE1, C64);
      add_op(10, 0, K_ACCRD, 0 * 4 + 0);

      // a1: y3 = 75 o0 - 18 o1 - 89 o2 - 50 o3, then y4 = 64 ee0 - 64 ee1
      term(6, 1, 1, MAC_MACZ, O_BASE + 0, C75);
      term(7, 1, 1, MAC_MSU, O_BASE + 3, C50);
      term(8, 2, 1, MAC_MSU, O_BASE + 1, C18);
      term(9, 1, 1, MAC_MSU, O_BASE + 2, C89);
      add_op(10, 1, K_ACCRD, 3 * 4 + 1);
      term(10, 2, 1, MAC_MACZ, EE0, C64);
      term(11, 0, 1, MAC_MSU, EE1, C64);
      add_op(12, 0, K_ACCRD, 4 * 4 + 1);

      // a2: y5 = 50 o0 - 89 o1 + 18 o2 + 75 o3, then y2 = 83 eo0 + 36 eo1
      term(8, 3, 2, MAC_MACZ, O_BASE + 0, C50);
      term(9, 2, 2, MAC_MAC, O_BASE + 3, C75);
      term(10, 3, 2, MAC_MSU, O_BASE + 1, C89);
      term(11, 1, 2, MAC_MAC, O_BASE + 2, C18);
      add_op(12, 1, K_ACCRD, 5 * 4 + 2);
      term(12, 2, 2, MAC_MACZ, EO0, C83);
      term(13, 0, 2, MAC_MAC, EO1, C36);
      add_op(14, 2, K_ACCRD, 2 * 4 + 2);

      // a3: y7 = 18 o0 - 50 o1 + 75 o2 - 89 o3, then y6 = 36 eo0 - 83 eo1
      term(11, 2, 3, MAC_MACZ, O_BASE + 0, C18);
      term(12, 3, 3, MAC_MSU, O_BASE + 3, C89);
      term(13, 1, 3, MAC_MSU, O_BASE + 1, C50);
      term(14, 3, 3, MAC_MAC, O_BASE + 2, C75);
      add_op(15, 1, K_ACCRD, 7 * 4 + 3);
      term(15, 2, 3, MAC_MACZ, EO0, C36);
      term(16, 1, 3, MAC_MSU, EO1, C83);
      add_op(17, 2, K_ACCRD, 6 * 4 + 3);

      // stores of y0 .. y7. All outputs of one row fall into one bank, so y1, y5 and y7 wait
      // for the next row and pair with its y0, y4 and y2 in other banks
      add_op(16, 5, K_STORE, 0);
      add_op(27, 4, K_STORE, 1);
      add_op(20, 4, K_STORE, 2);
      add_op(17, 4, K_STORE, 3);
      add_op(18, 4, K_STORE, 4);
      add_op(29, 5, K_STORE, 5);
      add_op(26, 4, K_STORE, 6);
      add_op(31, 5, K_STORE, 7);

      in_pointer = add_pointer(IN_REG, in_addr, 32, 13, 2);
      low_pointer = add_pointer(LOW_REG, out_addr, 4, 13, 3);
      high_pointer = add_pointer(HIGH_REG, out_addr + 32'(16 * rows), 4, 11, 3);
    endfunction

    // the outputs stored a row later take a second register on odd rows
    function int output_reg(int k, int iteration);
      if ((k == 1 || k == 5 || k == 7) && iteration % 2 == 1) return Y2_BASE + k;
      return Y_BASE + k;
    endfunction

    virtual function slot_t encode(int index, int iteration, int abs_time);
      kernel_op_t op;
      op = ops[index];
      case (op.kind)
        K_LOAD: return enc_ldw(X_BASE + op.arg, IN_REG, offset(in_pointer, in_addr + 32'(32 * iteration + 4 * op.arg), abs_time));
        K_ALU:
          case (op.arg)
            BF_E0, BF_E1, BF_E2, BF_E3: return enc_add(E_BASE + op.arg / 2, X_BASE + op.arg / 2, X_BASE + 7 - op.arg / 2);
            BF_O0, BF_O1, BF_O2, BF_O3: return enc_sub(O_BASE + op.arg / 2, X_BASE + op.arg / 2, X_BASE + 7 - op.arg / 2);
            BF_EE0: return enc_add(EE0, E_BASE + 0, E_BASE + 3);
            BF_EO0: return enc_sub(EO0, E_BASE + 0, E_BASE + 3);
            BF_EE1: return enc_add(EE1, E_BASE + 1, E_BASE + 2);
            default: return enc_sub(EO1, E_BASE + 1, E_BASE + 2);
          endcase
        K_MAC: return enc_raw(CLASS_MAC, term_op[op.arg], term_acc[op.arg], term_operand[op.arg], term_coef[op.arg], 0);
        K_ACCRD: return enc_accrd(output_reg(op.arg / 4, iteration), op.arg % 4, shift, 1, 1);
        K_STORE: begin
          int k;
          k = op.arg;
          if (k < 4)
            return enc_stw(output_reg(k, iteration), LOW_REG, offset(low_pointer, out_addr + 32'(4 * (rows * k + iteration)), abs_time));
          return enc_stw(output_reg(k, iteration), HIGH_REG, offset(high_pointer, out_addr + 32'(4 * (rows * k + iteration)), abs_time));
        end
        default: return pointer_op(op.arg);
      endcase
    endfunction

    function void setup(pg_kernel_builder builder, bit constants);
      slot_t ops[$];
      ops.push_back(enc_movi(IN_REG, int'(in_addr)));
      ops.push_back(enc_movi(LOW_REG, int'(out_addr)));
      ops.push_back(enc_movi(HIGH_REG, int'(out_addr) + 16 * rows));
      if (constants) begin
        ops.push_back(enc_movi(C64, 64));
        ops.push_back(enc_movi(C83, 83));
        ops.push_back(enc_movi(C36, 36));
        ops.push_back(enc_movi(C89, 89));
        ops.push_back(enc_movi(C75, 75));
        ops.push_back(enc_movi(C50, 50));
        ops.push_back(enc_movi(C18, 18));
      end
      builder.setup_ops(ops);
    endfunction
  endclass

  // 8-point integer DCT matrix, row k holding the basis function of frequency k
  function automatic int dct8_matrix(int k, int n);
    int coefficients[8][8] = '{
        '{64, 64, 64, 64, 64, 64, 64, 64},
        '{89, 75, 50, 18, -18, -50, -75, -89},
        '{83, 36, -36, -83, -83, -36, 36, 83},
        '{75, -18, -89, -50, 50, 89, 18, -75},
        '{64, -64, -64, 64, 64, -64, -64, 64},
        '{50, -89, 18, 75, -75, -18, 89, -50},
        '{36, -83, 83, -36, -36, 83, -83, 36},
        '{18, -50, 75, -89, 89, -75, 50, -18}};
    return coefficients[k][n];
  endfunction

  // 2-D DCT of 8x8 blocks: a row pass, then the same loop over its output as a column pass
  class pg_dct;
    int blocks;
    bit [31:0] in_addr;
    bit [31:0] mid_addr;
    bit [31:0] out_addr;
    bit [31:0] pixels[$];
    pg_dct_pass rows;
    pg_dct_pass columns;
    int row_shift;
    int column_shift;

    function new(int block_count, bit [31:0] base, int unsigned seed);
      pg_rng rng;
      blocks = block_count;
      in_addr = base;
      mid_addr = base + 32'h400;
      out_addr = base + 32'h800;
      row_shift = 4;
      column_shift = 8;
      rng = new(seed);
      for (int index = 0; index < 64 * blocks; index++) pixels.push_back(32'(rng.range(-128, 127)));
      rows = new("dct rows", 8 * blocks, in_addr, mid_addr, row_shift);
      columns = new("dct columns", 8 * blocks, mid_addr, out_addr, column_shift);
    endfunction

    function void image(pg_task_image image, bit [31:0] data_base);
      foreach (pixels[index]) put_word(image, data_base, in_addr + 32'(4 * index), pixels[index]);
    endfunction

    function int outputs();
      return 64 * blocks;
    endfunction

    // output m, k of block b sits at word 8*blocks*m + blocks*k + b of the output area
    function bit [31:0] output_addr(int n);
      return out_addr + 32'(4 * n);
    endfunction

    // straight matrix products Y = C X C^T with the rounding shift after each pass. Every
    // operand of a multiply-accumulate of the butterfly form must fit in 16 bits, which the
    // pixel range guarantees and which is checked here.
    function bit [31:0] expected(int n);
      int m;
      int k;
      int b;
      longint row_out[8];
      longint sum;
      m = n / (8 * blocks);
      k = (n % (8 * blocks)) / blocks;
      b = n % blocks;
      for (int r = 0; r < 8; r++) begin
        sum = 0;
        for (int c = 0; c < 8; c++) sum += dct8_matrix(k, c) * longint'($signed(pixels[64*b+8*r+c]));
        row_out[r] = readout(sum, row_shift);
        if (row_out[r] > 8191 || row_out[r] < -8192) $fatal(1, "dct: row output %0d overflows the 16-bit butterflies", row_out[r]);
      end
      sum = 0;
      for (int r = 0; r < 8; r++) sum += dct8_matrix(m, r) * row_out[r];
      return 32'(readout(sum, column_shift));
    endfunction
  endclass
