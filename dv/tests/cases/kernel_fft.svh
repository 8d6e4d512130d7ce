  // Radix-2 butterflies of one FFT stage: X = a + w*b and Y = a - w*b with a = in[k],
  // b = in[k+M] and w = tw[k] packed as complex Q15 words (real part in the low halfword), and
  // X and Y written as 32-bit real and imaginary words to re[k], re[k+M], im[k] and im[k+M].
  // The complex product takes the halves of w and b straight from the packed words. One
  // butterfly every four bundles, bounded by the load-store units (three loads and four stores).
  // The bundle of the pointer increment and the one after it read nothing written in the three
  // bundles before, so the loop body starts there.
  class pg_fft extends pg_kernel_loop;
    int butterflies;
    bit [31:0] in_addr;
    bit [31:0] tw_addr;
    bit [31:0] re_addr;
    bit [31:0] im_addr;
    bit [31:0] in_words[$];
    bit [31:0] tw_words[$];
    int pointer;

    localparam int POINTER_REG = 1;
    localparam int B_REG = 8;
    localparam int W_REG = 10;
    localparam int A_REG = 12;
    localparam int LOW_REG = 14;
    localparam int AR_REG = 15;
    localparam int AI_REG = 26;
    localparam int TR_REG = 17;
    localparam int TI_REG = 18;
    localparam int RESULT_REG = 20;
    localparam int Y_RE_REG = 24;

    // operation indices
    localparam int OP_B = 0;
    localparam int OP_W = 1;
    localparam int OP_A = 2;
    localparam int OP_RE0 = 0;
    localparam int OP_RE1 = 1;
    localparam int OP_IM0 = 2;
    localparam int OP_IM1 = 3;
    localparam int OP_LOW = 0;
    localparam int OP_AR = 1;
    localparam int OP_AI = 2;

    function new(int count, bit [31:0] base, int unsigned seed);
      pg_rng rng;
      bit [31:0] middle;
      name = "fft";
      butterflies = count;
      ii = 4;
      unroll = 2;
      iterations = count;
      bound = "load-store units: three loads and four stores per butterfly";

      // one pointer reaches every array. b and w, a and X.im, X.re and the previous Y.im sit
      // in different banks
      middle = base + 32'h200;
      in_addr = middle - 32'd448;
      tw_addr = middle - 32'd188;
      re_addr = middle - 32'd48;
      im_addr = middle + 32'd216;
      rng = new(seed);
      for (int index = 0; index < 2 * count; index++) in_words.push_back({16'(rng.range(-32768, 32767)), 16'(rng.range(-32768, 32767))});
      for (int k = 0; k < count; k++) begin
        real angle;
        angle = 3.14159265358979 * k / count;
        tw_words.push_back({16'($rtoi(-32767.0 * $sin(angle))), 16'($rtoi(32767.0 * $cos(angle)))});
      end

      // memory
      add_op(-1, 4, K_LOAD, OP_A);
      add_op(0, 4, K_LOAD, OP_B);
      add_op(0, 5, K_LOAD, OP_W);
      add_op(10, 4, K_STORE, 0);
      add_op(11, 5, K_STORE, 2);
      add_op(13, 4, K_STORE, 1);
      add_op(14, 5, K_STORE, 3);

      // w*b: real part in a0, imaginary part in a1
      add_op(3, 0, K_MAC, OP_RE0);
      add_op(4, 1, K_MAC, OP_RE1);
      add_op(4, 3, K_MAC, OP_IM0);
      add_op(5, 3, K_MAC, OP_IM1);
      add_op(5, 1, K_ACCRD, 0);
      add_op(6, 2, K_ACCRD, 1);

      // halves of a
      add_op(4, 0, K_SHIFT, OP_LOW);
      add_op(5, 2, K_SHIFT, OP_AR);
      add_op(5, 0, K_SHIFT, OP_AI);

      // sums and differences: X.re, Y.re, X.im, Y.im
      add_op(7, 1, K_ALU, 0);
      add_op(7, 2, K_ALU, 1);
      add_op(10, 0, K_ALU, 2);
      add_op(10, 1, K_ALU, 3);
      pointer = add_pointer(POINTER_REG, middle, 4, 4, 2);
    endfunction

    virtual function slot_t encode(int index, int iteration, int abs_time);
      kernel_op_t op;
      int copy;
      op = ops[index];
      copy = iteration % 2;
      case (op.kind)
        K_LOAD:
          case (op.arg)
            OP_B: return enc_ldw(B_REG + copy, POINTER_REG, offset(pointer, in_addr + 32'(4 * (iteration + butterflies)), abs_time));
            OP_W: return enc_ldw(W_REG + copy, POINTER_REG, offset(pointer, tw_addr + 32'(4 * iteration), abs_time));
            default: return enc_ldw(A_REG + copy, POINTER_REG, offset(pointer, in_addr + 32'(4 * iteration), abs_time));
          endcase
        K_MAC:
          case (op.arg)
            OP_RE0: return enc_macz(0, W_REG + copy, B_REG + copy, 0);
            OP_RE1: return enc_msu(0, W_REG + copy, B_REG + copy, MFN_HI_A | MFN_HI_B);
            OP_IM0: return enc_macz(1, W_REG + copy, B_REG + copy, MFN_HI_B);
            default: return enc_mac(1, W_REG + copy, B_REG + copy, MFN_HI_A);
          endcase
        K_ACCRD: return enc_accrd(TR_REG + op.arg, op.arg, 15, 1, 1);
        K_SHIFT:
          case (op.arg)
            OP_LOW: return enc_shli(LOW_REG, A_REG + copy, 16);
            OP_AR: return enc_srai(AR_REG, LOW_REG, 16);
            default: return enc_srai(AI_REG + copy, A_REG + copy, 16);
          endcase
        K_ALU:
          case (op.arg)
            0: return enc_add(RESULT_REG, AR_REG, TR_REG);
            1: return enc_sub(Y_RE_REG + copy, AR_REG, TR_REG);
            2: return enc_add(RESULT_REG + 2, AI_REG + copy, TI_REG);
            default: return enc_sub(RESULT_REG + 3, AI_REG + copy, TI_REG);
          endcase
        K_STORE: begin
          bit [31:0] address;
          address = ((op.arg >= 2) ? im_addr : re_addr) + 32'(4 * (iteration + ((op.arg % 2) ? butterflies : 0)));
          return enc_stw((op.arg == 1) ? Y_RE_REG + copy : RESULT_REG + op.arg, POINTER_REG,
                         offset(pointer, address, abs_time));
        end
        default: return pointer_op(op.arg);
      endcase
    endfunction

    function void setup(pg_kernel_builder builder);
      slot_t ops[$];
      ops.push_back(enc_movi(POINTER_REG, int'(pointer_base[pointer])));
      builder.setup_ops(ops);
    endfunction

    function void image(pg_task_image image, bit [31:0] data_base);
      foreach (in_words[index]) put_word(image, data_base, in_addr + 32'(4 * index), in_words[index]);
      foreach (tw_words[index]) put_word(image, data_base, tw_addr + 32'(4 * index), tw_words[index]);
    endfunction

    // outputs 0 .. 2M-1 are the real parts, 2M .. 4M-1 the imaginary parts
    function int outputs();
      return 4 * butterflies;
    endfunction

    function bit [31:0] output_addr(int n);
      if (n < 2 * butterflies) return re_addr + 32'(4 * n);
      return im_addr + 32'(4 * (n - 2 * butterflies));
    endfunction

    // complex arithmetic on the unpacked halves
    function bit [31:0] expected(int n);
      int k;
      bit imaginary;
      bit lower;
      longint ar;
      longint ai;
      longint br;
      longint bi;
      longint wr;
      longint wi;
      longint tr;
      longint ti;
      imaginary = n >= 2 * butterflies;
      k = n % butterflies;
      lower = (n % (2 * butterflies)) >= butterflies;
      ar = sample16(in_words[k], 0);
      ai = sample16(in_words[k], 1);
      br = sample16(in_words[k+butterflies], 0);
      bi = sample16(in_words[k+butterflies], 1);
      wr = sample16(tw_words[k], 0);
      wi = sample16(tw_words[k], 1);
      tr = readout(wr * br - wi * bi, 15);
      ti = readout(wr * bi + wi * br, 15);
      if (!imaginary) return 32'(lower ? ar - tr : ar + tr);
      return 32'(lower ? ai - ti : ai + ti);
    endfunction
  endclass
