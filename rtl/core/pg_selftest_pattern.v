`include "pg_defs.vh"

module pg_selftest_pattern (
    input  wire [          31:0] state,
    input  wire [           1:0] operator,
    input  wire                  corner,
    input  wire [           5:0] corner_index,
    output wire [          31:0] next_state,
    output wire [          31:0] value,
    output wire [          31:0] operand_a,
    output wire [          31:0] operand_b,
    output reg  [`PG_SLOT_W-1:0] slot,
    output reg                   writes_register,
    output wire [          31:0] immediate,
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

  always @* begin
    case (z[15:13])
      3'd0: acc_value = 40'h00_0000_0000;
      3'd1: acc_value = 40'hFF_FFFF_FFFF;
      3'd2: acc_value = 40'h7F_FFFF_FFFF;
      3'd3: acc_value = 40'h80_0000_0000;
      3'd4: acc_value = 40'h00_7FFF_FFFF;
      3'd5: acc_value = 40'hFF_8000_0000;
      3'd6: acc_value = 40'h00_8000_0000;
      default: acc_value = 40'h55_AAAA_5555;
    endcase
  end

  assign operand_a = corner ? corner_v(corner_index[2:0]) : x;
  assign operand_b = corner ? corner_v(corner_index[5:3]) : y;
  assign acc_load  = corner && (operator == `PG_OPERATOR_MAC);

  // movhi takes b's low half as its immediate
  assign immediate = {16'd0, operand_b[15:0]};

  // operation from z
  wire [2:0] compare_cond = (z[6:5] == 2'b11) ? {2'b10, z[4]} : z[6:4];
  wire [2:0] mac_op = (z[5:4] == 2'b11) ? `PG_MAC_MAC : z[5:3];

  always @* begin
    slot = {`PG_SLOT_W{1'b0}};
    writes_register = 1'b1;
    case (operator)
      `PG_OPERATOR_ALU: begin
        slot[`PG_F_CLASS] = `PG_CLASS_ALU;
        if (z[3:0] <= `PG_FN_MOV) begin
          slot[`PG_F_OP] = `PG_ALU_RR;
          slot[`PG_F_FN] = z[3:0];
        end else if (z[3:0] == 4'd11) begin
          slot[`PG_F_OP] = `PG_ALU_MOVHI;
        end else begin
          slot[`PG_F_OP]   = `PG_ALU_CMP;
          slot[`PG_F_COND] = compare_cond;
          writes_register  = 1'b0;
        end
      end
      `PG_OPERATOR_SHIFT: begin
        slot[`PG_F_CLASS] = `PG_CLASS_SHIFT;
        if (z[2:0] <= 3'd4) begin
          slot[`PG_F_OP] = `PG_SHIFT_RR;
          slot[`PG_F_FN] = {1'b0, z[2:0]};
        end else begin
          slot[`PG_F_OP] = `PG_SHIFT_SAT;
          slot[`PG_F_SHAMT] = operand_b[4:0];
        end
      end
      default: begin
        slot[`PG_F_CLASS] = `PG_CLASS_MAC;
        slot[`PG_F_OP] = mac_op;
        slot[`PG_F_FN] = {1'b0, z[2:0]};
        if (mac_op == `PG_MAC_ACCRD) begin
          slot[`PG_F_SHAMT] = z[10:6];
        end
        writes_register = (mac_op == `PG_MAC_MUL) || (mac_op == `PG_MAC_ACCRD);
      end
    endcase
  end

endmodule
