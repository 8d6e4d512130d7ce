`include "pg_defs.vh"

module exec_unit_tb;

  localparam int RandomCases = 20000;
  localparam int AccWidth = `PG_ACC_W;

  // alu
  logic [ 2:0] alu_op;
  logic [ 3:0] alu_fn;
  logic [ 2:0] alu_cond;
  logic [31:0] alu_a;
  logic [31:0] alu_b;
  logic [31:0] alu_imm;
  logic [31:0] alu_result;

  pg_alu u_alu (
      .op(alu_op),
      .fn(alu_fn),
      .cond(alu_cond),
      .operand_a(alu_a),
      .operand_b(alu_b),
      .immediate(alu_imm),
      .result(alu_result)
  );

  // shifter
  logic [2:0] shift_op;
  logic [3:0] shift_fn;
  logic [4:0] shift_shamt;
  logic [31:0] shift_a;
  logic [4:0] shift_b;
  logic [31:0] shift_result;
  logic shift_saturated;

  pg_shifter u_shifter (
      .op(shift_op),
      .fn(shift_fn),
      .shamt(shift_shamt),
      .operand_a(shift_a),
      .register_amount(shift_b),
      .result(shift_result),
      .saturated(shift_saturated)
  );

  // multiply-accumulate
  logic [2:0] mac_fn;
  logic [31:0] mac_a;
  logic [31:0] mac_b;
  logic [31:0] mac_product;
  logic [AccWidth-1:0] mac_accumulator;
  logic mac_clear;
  logic mac_subtract;
  logic [31:0] mac_term;
  logic mac_term_signed;
  logic [AccWidth-1:0] mac_accumulate;

  pg_mac u_mac (
      .fn(mac_fn),
      .operand_a(mac_a),
      .operand_b(mac_b),
      .product(mac_product),
      .accumulator(mac_accumulator),
      .clear(mac_clear),
      .subtract(mac_subtract),
      .term(mac_term),
      .term_signed(mac_term_signed),
      .accumulate(mac_accumulate)
  );

  int checks;
  int failures;

  task automatic expect_equal(logic [63:0] actual, logic [63:0] expected, string what);
    checks++;
    if (actual !== expected) begin
      failures++;
      if (failures <= 20) $error("%s: got %0h, expected %0h", what, actual, expected);
    end
  endtask

  // operands with a bias towards the values where arithmetic changes behaviour
  function automatic logic [31:0] pick_word();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h0000_0000;
      1: return 32'hFFFF_FFFF;
      2: return 32'h7FFF_FFFF;
      3: return 32'h8000_0000;
      4: return 32'(1) << $urandom_range(0, 31);
      5: return 32'($signed($urandom_range(0, 64)) - 32);
      6: return {($urandom_range(0, 1) != 0) ? 16'h8000 : 16'h7FFF, 16'($urandom)};
      7: return {16'($urandom), ($urandom_range(0, 1) != 0) ? 16'h8000 : 16'hFFFF};
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [31:0] sign_extend(logic [31:0] value, int bits);
    logic [31:0] mask;
    mask = (32'd1 << bits) - 1;
    return value[bits-1] ? (value | ~mask) : (value & mask);
  endfunction

  // reference alu from the instruction set tables
  function automatic bit reference_condition(logic [2:0] cond, logic [31:0] a, logic [31:0] b);
    case (cond)
      `PG_COND_EQ:  return a == b;
      `PG_COND_NE:  return a != b;
      `PG_COND_LT:  return $signed(a) < $signed(b);
      `PG_COND_GE:  return $signed(a) >= $signed(b);
      `PG_COND_LTU: return a < b;
      default:      return a >= b;
    endcase
  endfunction

  function automatic logic [31:0] reference_alu(logic [2:0] op, logic [3:0] fn, logic [2:0] cond,
                                                logic [31:0] a, logic [31:0] b, logic [31:0] imm);
    case (op)
      `PG_ALU_RR: begin
        case (fn)
          `PG_FN_ADD:  return a + b;
          `PG_FN_SUB:  return a - b;
          `PG_FN_AND:  return a & b;
          `PG_FN_OR:   return a | b;
          `PG_FN_XOR:  return a ^ b;
          `PG_FN_ANDN: return a & ~b;
          `PG_FN_MIN:  return ($signed(a) < $signed(b)) ? a : b;
          `PG_FN_MAX:  return ($signed(a) > $signed(b)) ? a : b;
          `PG_FN_MINU: return (a < b) ? a : b;
          `PG_FN_MAXU: return (a > b) ? a : b;
          default:     return a;
        endcase
      end
      `PG_ALU_ADDI:  return a + imm;
      `PG_ALU_MOVI:  return imm;
      `PG_ALU_MOVHI: return {imm[15:0], a[15:0]};
      `PG_ALU_CMP:   return {31'd0, reference_condition(cond, a, b)};
      `PG_ALU_CMPI:  return {31'd0, reference_condition(cond, a, imm)};
      `PG_ALU_ANDI:  return a & imm;
      default:       return a | imm;
    endcase
  endfunction

  // reference shifter, in 64-bit arithmetic
  function automatic logic [31:0] reference_shift(logic [2:0] op, logic [3:0] fn, logic [4:0] shamt,
                                                  logic [31:0] a, logic [4:0] b);
    int amount;
    longint value;
    longint high;
    longint low;
    amount = (op == `PG_SHIFT_RR) ? int'(b) : int'(shamt);
    if (op == `PG_SHIFT_SAT) begin
      value = longint'($signed(a));
      high  = (longint'(1) << shamt) - 1;
      low   = -(longint'(1) << shamt);
      if (value > high) return 32'(high);
      if (value < low) return 32'(low);
      return a;
    end
    case (fn)
      `PG_SFN_SHL: return a << amount;
      `PG_SFN_SHR: return a >> amount;
      `PG_SFN_SRA: return 32'($signed(a) >>> amount);
      `PG_SFN_ROR: return (a >> amount) | (a << (32 - amount));
      default: begin
        value = longint'($signed(a)) * (longint'(1) << amount);
        if (value > longint'(32'h7FFF_FFFF)) return 32'h7FFF_FFFF;
        if (value < -longint'(32'h8000_0000)) return 32'h8000_0000;
        return 32'(value);
      end
    endcase
  endfunction

  // saturation flag: SAT clamped or SSHL out of range
  function automatic bit reference_shift_saturated(
      logic [2:0] op, logic [3:0] fn, logic [4:0] shamt, logic [31:0] a, logic [4:0] b);
    int amount;
    longint value;
    amount = (op == `PG_SHIFT_RR) ? int'(b) : int'(shamt);
    if (op == `PG_SHIFT_SAT) begin
      value = longint'($signed(a));
      return (value > (longint'(1) << shamt) - 1) || (value < -(longint'(1) << shamt));
    end
    if (fn != `PG_SFN_SSHL) return 1'b0;
    value = longint'($signed(a)) * (longint'(1) << amount);
    return (value > longint'(32'h7FFF_FFFF)) || (value < -longint'(32'h8000_0000));
  endfunction

  // reference multiply and accumulate
  function automatic logic [31:0] reference_product(logic [2:0] fn, logic [31:0] a, logic [31:0] b);
    logic [15:0] half_a;
    logic [15:0] half_b;
    int signed_value;
    int unsigned unsigned_value;
    half_a = fn[0] ? a[31:16] : a[15:0];
    half_b = fn[1] ? b[31:16] : b[15:0];
    signed_value = int'($signed(half_a)) * int'($signed(half_b));
    unsigned_value = int'(half_a) * int'(half_b);
    return fn[2] ? unsigned_value : signed_value;
  endfunction

  // arithmetic modulo 2^40
  function automatic logic [AccWidth-1:0] reference_accumulate(logic [AccWidth-1:0] accumulator,
                                                               bit clear, bit subtract,
                                                               logic [31:0] term, bit term_signed);
    logic signed [AccWidth-1:0] base;
    logic signed [AccWidth-1:0] addend;
    base   = clear ? '0 : accumulator;
    addend = term_signed ? AccWidth'($signed(term)) : AccWidth'(term);
    return subtract ? base - addend : base + addend;
  endfunction

  task automatic check_alu(logic [2:0] op, logic [3:0] fn, logic [2:0] cond, logic [31:0] a,
                           logic [31:0] b, logic [31:0] imm);
    alu_op = op;
    alu_fn = fn;
    alu_cond = cond;
    alu_a = a;
    alu_b = b;
    alu_imm = imm;
    #1;
    expect_equal(64'(alu_result), 64'(reference_alu(op, fn, cond, a, b, imm)), $sformatf(
                 "alu op %0d fn %0d cond %0d a %08h b %08h imm %08h", op, fn, cond, a, b, imm));
  endtask

  task automatic check_shift(logic [2:0] op, logic [3:0] fn, logic [4:0] shamt, logic [31:0] a,
                             logic [4:0] b);
    shift_op = op;
    shift_fn = fn;
    shift_shamt = shamt;
    shift_a = a;
    shift_b = b;
    #1;
    expect_equal(64'(shift_result), 64'(reference_shift(op, fn, shamt, a, b)), $sformatf(
                 "shift op %0d fn %0d shamt %0d a %08h amount %0d", op, fn, shamt, a, b));
    expect_equal(64'(shift_saturated), 64'(reference_shift_saturated(op, fn, shamt, a, b)),
                 $sformatf(
                 "shift flag op %0d fn %0d shamt %0d a %08h amount %0d", op, fn, shamt, a, b));
  endtask

  task automatic check_mac(logic [2:0] fn, logic [31:0] a, logic [31:0] b,
                           logic [AccWidth-1:0] accumulator, bit clear, bit subtract,
                           logic [31:0] term, bit term_signed);
    mac_fn = fn;
    mac_a = a;
    mac_b = b;
    mac_accumulator = accumulator;
    mac_clear = clear;
    mac_subtract = subtract;
    mac_term = term;
    mac_term_signed = term_signed;
    #1;
    expect_equal(64'(mac_product), 64'(reference_product(fn, a, b)), $sformatf(
                 "product fn %0d a %08h b %08h", fn, a, b));
    expect_equal(64'(mac_accumulate), 64'(reference_accumulate(
                 accumulator, clear, subtract, term, term_signed)), $sformatf(
                 "accumulate %010h clear %0d subtract %0d term %08h signed %0d",
                 accumulator,
                 clear,
                 subtract,
                 term,
                 term_signed
                 ));
  endtask

  // legal encodings only
  function automatic logic [3:0] pick_alu_fn();
    return 4'($urandom_range(`PG_FN_ADD, `PG_FN_MOV));
  endfunction

  function automatic logic [2:0] pick_cond();
    return 3'($urandom_range(`PG_COND_EQ, `PG_COND_GEU));
  endfunction

  function automatic logic [31:0] pick_immediate(logic [2:0] op);
    if (op == `PG_ALU_MOVI || op == `PG_ALU_MOVHI) return sign_extend(pick_word(), 16);
    return sign_extend(pick_word(), 10);
  endfunction

  function automatic logic [AccWidth-1:0] pick_accumulator();
    case ($urandom_range(
        0, 4
    ))
      0: return {1'b0, {(AccWidth - 1) {1'b1}}};
      1: return {1'b1, {(AccWidth - 1) {1'b0}}};
      2: return '1;
      default: return {8'($urandom), 32'($urandom)};
    endcase
  endfunction

  int seed;
  logic [31:0] corners[6] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'h0000_8000
  };

  initial begin
    logic [2:0] op;
    checks   = 0;
    failures = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // directed corners: every legal function on every corner pair
    foreach (corners[i]) begin
      foreach (corners[j]) begin
        for (int f = int'(`PG_FN_ADD); f <= `PG_FN_MOV; f++)
        check_alu(`PG_ALU_RR, 4'(f), 3'd0, corners[i], corners[j], 32'd0);
        for (int c = int'(`PG_COND_EQ); c <= `PG_COND_GEU; c++) begin
          check_alu(`PG_ALU_CMP, 4'd0, 3'(c), corners[i], corners[j], 32'd0);
          check_alu(`PG_ALU_CMPI, 4'd0, 3'(c), corners[i], 32'd0, sign_extend(corners[j], 10));
        end
        for (int f = int'(`PG_SFN_SHL); f <= `PG_SFN_SSHL; f++)
        check_shift(`PG_SHIFT_RR, 4'(f), 5'd0, corners[i], corners[j][4:0]);
        for (int m = 0; m < 8; m++)
        check_mac(3'(m), corners[i], corners[j], '0, 1'b0, 1'b0, corners[j], 1'b1);
      end
    end

    // every shift amount and saturation width
    foreach (corners[i]) begin
      for (int s = 0; s < 32; s++) begin
        for (int f = int'(`PG_SFN_SHL); f <= `PG_SFN_SSHL; f++)
        check_shift(`PG_SHIFT_RI, 4'(f), 5'(s), corners[i], 5'd0);
        check_shift(`PG_SHIFT_SAT, 4'd0, 5'(s), corners[i], 5'd0);
        check_shift(`PG_SHIFT_SAT, 4'd0, 5'(s), 32'(1) << s, 5'd0);
        check_shift(`PG_SHIFT_SAT, 4'd0, 5'(s), -(32'(1) << s), 5'd0);
      end
    end

    // accumulator wrap at both ends of the 40-bit range
    check_mac(3'd0, 32'd0, 32'd0, {1'b0, {(AccWidth - 1) {1'b1}}}, 1'b0, 1'b0, 32'd1, 1'b1);
    check_mac(3'd0, 32'd0, 32'd0, {1'b1, {(AccWidth - 1) {1'b0}}}, 1'b0, 1'b1, 32'd1, 1'b1);
    check_mac(3'd0, 32'd0, 32'd0, '1, 1'b0, 1'b0, 32'hFFFF_FFFF, 1'b0);
    check_mac(3'd0, 32'd0, 32'd0, '1, 1'b1, 1'b1, 32'h8000_0000, 1'b1);

    // random operations
    for (int n = 0; n < RandomCases; n++) begin
      op = 3'($urandom_range(0, 7));
      check_alu(op, pick_alu_fn(), pick_cond(), pick_word(), pick_word(), pick_immediate(op));
      check_shift(3'($urandom_range(`PG_SHIFT_RR, `PG_SHIFT_SAT)), 4'($urandom_range(
                  `PG_SFN_SHL, `PG_SFN_SSHL)), 5'($urandom), pick_word(), 5'($urandom));
      check_mac(3'($urandom), pick_word(), pick_word(), pick_accumulator(), 1'($urandom),
                1'($urandom), pick_word(), 1'($urandom));
    end

    $display("exec operators, seed %0d: %0d checks, %0d failures", seed, checks, failures);
    if (checks == 0) $error("no checks ran");
    if (failures != 0) $error("exec operator unit test failed");
    $finish;
  end

endmodule
