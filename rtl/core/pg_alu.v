`include "pg_defs.vh"

module pg_alu (
    input  wire [ 2:0] op,
    input  wire [ 3:0] fn,
    input  wire [ 2:0] cond,
    input  wire [31:0] operand_a,
    input  wire [31:0] operand_b,
    input  wire [31:0] immediate,
    output reg  [31:0] result
);

  wire register_form = (op == `PG_ALU_RR) || (op == `PG_ALU_CMP);
  wire [31:0] second = register_form ? operand_b : immediate;

  // shared adder, subtracting for everything but add
  wire add = ((op == `PG_ALU_RR) && (fn == `PG_FN_ADD)) || (op == `PG_ALU_ADDI);
  wire [31:0] addend = add ? second : ~second;
  wire [32:0] sum = {1'b0, operand_a} + {1'b0, addend} + {32'd0, !add};

  // comparison flags
  wire equal = operand_a == second;
  wire less_unsigned = !sum[32];
  wire less_signed = (operand_a[31] != second[31]) ? operand_a[31] : sum[31];

  reg condition;

  always @* begin
    case (cond)
      `PG_COND_EQ:  condition = equal;
      `PG_COND_NE:  condition = !equal;
      `PG_COND_LT:  condition = less_signed;
      `PG_COND_GE:  condition = !less_signed;
      `PG_COND_LTU: condition = less_unsigned;
      `PG_COND_GEU: condition = !less_unsigned;
      default:      condition = 1'b0;
    endcase
  end

  // register-form functions
  reg [31:0] register_result;

  always @* begin
    case (fn)
      `PG_FN_ADD:  register_result = sum[31:0];
      `PG_FN_SUB:  register_result = sum[31:0];
      `PG_FN_AND:  register_result = operand_a & operand_b;
      `PG_FN_OR:   register_result = operand_a | operand_b;
      `PG_FN_XOR:  register_result = operand_a ^ operand_b;
      `PG_FN_ANDN: register_result = operand_a & ~operand_b;
      `PG_FN_MIN:  register_result = less_signed ? operand_a : operand_b;
      `PG_FN_MAX:  register_result = less_signed ? operand_b : operand_a;
      `PG_FN_MINU: register_result = less_unsigned ? operand_a : operand_b;
      `PG_FN_MAXU: register_result = less_unsigned ? operand_b : operand_a;
      `PG_FN_MOV:  register_result = operand_a;
      default:     register_result = 32'd0;
    endcase
  end

  // compares deliver their flag in bit 0
  always @* begin
    case (op)
      `PG_ALU_RR:    result = register_result;
      `PG_ALU_ADDI:  result = sum[31:0];
      `PG_ALU_MOVI:  result = immediate;
      `PG_ALU_MOVHI: result = {immediate[15:0], operand_a[15:0]};
      `PG_ALU_CMP:   result = {31'd0, condition};
      `PG_ALU_CMPI:  result = {31'd0, condition};
      `PG_ALU_ANDI:  result = operand_a & immediate;
      default:       result = operand_a | immediate;
    endcase
  end

endmodule
