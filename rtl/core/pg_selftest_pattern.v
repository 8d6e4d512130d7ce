`include "pg_defs.vh"

module pg_selftest_pattern (
    input  wire [          31:0] state,
    input  wire [           1:0] operator,
    input  wire                  corner,
    input  wire                  walk,
    input  wire [           5:0] pattern_index,
    // a top-off pattern of the generated table replaces the drawn one
    input  wire                  topoff,
    input  wire [           2:0] topoff_op,
    input  wire [           3:0] topoff_fn,
    input  wire [           4:0] topoff_select,
    input  wire [          31:0] topoff_a,
    input  wire [          31:0] topoff_b,
    input  wire [          31:0] topoff_imm,
    input  wire                  topoff_load,
    input  wire [ `PG_ACC_W-1:0] topoff_acc,
    output wire [          31:0] next_state,
    output wire [          31:0] value,
    output reg  [          31:0] operand_a,
    output reg  [          31:0] operand_b,
    output reg  [`PG_SLOT_W-1:0] slot,
    output reg                   writes_register,
    output reg  [          31:0] immediate,
    output wire                  acc_load,
    output reg  [ `PG_ACC_W-1:0] acc_value
);

  // three lfsr steps per pattern
  function [31:0] lfsr_step;
    input [31:0] current;
    begin
      lfsr_step = {current[30:0], 1'b0} ^ (current[31] ? `PG_LFSR_TAPS : 32'd0);
    end
  endfunction

  wire [31:0] x = lfsr_step(state);
  wire [31:0] y = lfsr_step(x);
  wire [31:0] z = lfsr_step(y);

  assign next_state = z;
  assign value = x;

  // corner values
  function [31:0] corner_v;
    input [2:0] index;
    begin
      case (index)
        3'd0: corner_v = 32'h0000_0000;
        3'd1: corner_v = 32'hFFFF_FFFF;
        3'd2: corner_v = 32'h7FFF_FFFF;
        3'd3: corner_v = 32'h8000_0000;
        3'd4: corner_v = 32'h0000_0001;
        3'd5: corner_v = 32'h5555_AAAA;
        3'd6: corner_v = 32'h7FFF_8000;
        default: corner_v = 32'h8000_7FFF;
      endcase
    end
  endfunction

  reg [`PG_ACC_W-1:0] corner_acc;

  always @* begin
    case (z[15:13])
      3'd0: corner_acc = 40'h00_0000_0000;
      3'd1: corner_acc = 40'hFF_FFFF_FFFF;
      3'd2: corner_acc = 40'h7F_FFFF_FFFF;
      3'd3: corner_acc = 40'h80_0000_0000;
      3'd4: corner_acc = 40'h00_7FFF_FFFF;
      3'd5: corner_acc = 40'hFF_8000_0000;
      3'd6: corner_acc = 40'h00_8000_0000;
      default: corner_acc = 40'h55_AAAA_5555;
    endcase
  end

  // the test accumulator loads before every corner pattern and where a top-off pattern asks
  assign acc_load = (operator == `PG_OPERATOR_MAC) && (corner || (topoff && topoff_load));

  always @* begin
    acc_value = topoff ? topoff_acc : corner_acc;
  end

  // operation fields from z
  wire [3:0] alu_fn = (z[6:3] > `PG_FN_MOV) ? z[6:3] - 4'd5 : z[6:3];
  wire [2:0] compare_cond = (z[9:8] == 2'b11) ? {2'b10, z[7]} : z[9:7];
  wire [2:0] alu_op = walk ? (z[0] ? `PG_ALU_CMPI : `PG_ALU_CMP) : z[2:0];
  wire alu_register_form = (alu_op == `PG_ALU_RR) || (alu_op == `PG_ALU_CMP);
  wire alu_compare = (alu_op == `PG_ALU_CMP) || (alu_op == `PG_ALU_CMPI);
  wire shift_saturate = z[2:0] > 3'd4;
  wire shift_register_form = !shift_saturate && !z[3];
  wire [2:0] mac_op = (z[5:4] == 2'b11) ? `PG_MAC_MAC : z[5:3];

  // walk operands, one bit apart for the alu and just within or past a field edge for the shifter
  wire [31:0] walk_bit = 32'd1 << pattern_index[4:0];
  wire [4:0] field_shift = shift_saturate ? ~y[4:0] : y[4:0];
  wire [31:0] signed_field = $unsigned($signed(x) >>> field_shift);

  reg [31:0] pattern_a;
  reg [31:0] pattern_b;

  always @* begin
    if (corner) begin
      pattern_a = corner_v(pattern_index[2:0]);
      pattern_b = corner_v(pattern_index[5:3]);
    end else if (walk && (operator == `PG_OPERATOR_ALU)) begin
      pattern_a = x;
      pattern_b = x ^ walk_bit;
    end else if (walk && (operator == `PG_OPERATOR_SHIFT)) begin
      pattern_a = signed_field ^ walk_bit;
      pattern_b = y;
    end else begin
      pattern_a = x;
      pattern_b = y;
    end
  end

  // b goes to the operand that the operation reads and its complement to the other input
  always @* begin
    operand_a = pattern_a;
    operand_b = pattern_b;
    immediate = ~pattern_b;
    slot = {`PG_SLOT_W{1'b0}};
    writes_register = 1'b1;
    case (operator)
      `PG_OPERATOR_ALU: begin
        slot[`PG_F_CLASS] = `PG_CLASS_ALU;
        slot[`PG_F_OP] = alu_op;
        slot[`PG_F_FN] = alu_fn;
        if (!alu_register_form) begin
          operand_b = ~pattern_b;
          immediate = pattern_b;
        end
        if (alu_compare) begin
          slot[`PG_F_COND] = compare_cond;
          writes_register  = 1'b0;
        end
      end
      `PG_OPERATOR_SHIFT: begin
        slot[`PG_F_CLASS] = `PG_CLASS_SHIFT;
        immediate = 32'd0;
        if (shift_saturate) begin
          slot[`PG_F_OP] = `PG_SHIFT_SAT;
          slot[`PG_F_SHAMT] = pattern_b[4:0];
          operand_b = {27'd0, ~pattern_b[4:0]};
        end else if (shift_register_form) begin
          slot[`PG_F_OP] = `PG_SHIFT_RR;
          slot[`PG_F_FN] = {1'b0, z[2:0]};
          slot[`PG_F_SHAMT] = ~pattern_b[4:0];
          operand_b = {27'd0, pattern_b[4:0]};
        end else begin
          slot[`PG_F_OP] = `PG_SHIFT_RI;
          slot[`PG_F_FN] = {1'b0, z[2:0]};
          slot[`PG_F_SHAMT] = pattern_b[4:0];
          operand_b = {27'd0, ~pattern_b[4:0]};
        end
      end
      default: begin
        immediate = 32'd0;
        slot[`PG_F_CLASS] = `PG_CLASS_MAC;
        slot[`PG_F_OP] = mac_op;
        slot[`PG_F_FN] = {1'b0, z[2:0]};
        if (mac_op == `PG_MAC_ACCRD) begin
          slot[`PG_F_SHAMT] = z[10:6];
        end
        writes_register = (mac_op == `PG_MAC_MUL) || (mac_op == `PG_MAC_ACCRD);
      end
    endcase

    // a top-off pattern gives every input as the table holds it; the condition field only on a
    // compare and the shift field only on a shift or ACCRD, as for the drawn patterns
    if (topoff) begin
      operand_a = topoff_a;
      operand_b = topoff_b;
      immediate = topoff_imm;
      slot = {`PG_SLOT_W{1'b0}};
      slot[`PG_F_OP] = topoff_op;
      slot[`PG_F_FN] = topoff_fn;
      writes_register = 1'b1;
      case (operator)
        `PG_OPERATOR_ALU: begin
          slot[`PG_F_CLASS] = `PG_CLASS_ALU;
          if ((topoff_op == `PG_ALU_CMP) || (topoff_op == `PG_ALU_CMPI)) begin
            slot[`PG_F_COND] = topoff_select[2:0];
            writes_register  = 1'b0;
          end
        end
        `PG_OPERATOR_SHIFT: begin
          slot[`PG_F_CLASS] = `PG_CLASS_SHIFT;
          slot[`PG_F_SHAMT] = topoff_select;
        end
        default: begin
          slot[`PG_F_CLASS] = `PG_CLASS_MAC;
          if (topoff_op == `PG_MAC_ACCRD) begin
            slot[`PG_F_SHAMT] = topoff_select;
          end
          writes_register = (topoff_op == `PG_MAC_MUL) || (topoff_op == `PG_MAC_ACCRD);
        end
      endcase
    end
  end

endmodule
