`include "pg_defs.vh"

module pg_shifter (
    input  wire [ 2:0] op,
    input  wire [ 3:0] fn,
    input  wire [ 4:0] shamt,
    input  wire [31:0] operand_a,
    input  wire [ 4:0] register_amount,
    output wire [31:0] result,
    output wire        saturated
);

  wire saturate_only = op == `PG_SHIFT_SAT;
  wire saturating_left = !saturate_only && (fn == `PG_SFN_SSHL);
  wire left = !saturate_only && ((fn == `PG_SFN_SHL) || (fn == `PG_SFN_SSHL));
  wire [4:0] amount = (op == `PG_SHIFT_RR) ? register_amount : shamt;

  // left shifts run through the right funnel on bit-reversed data
  reg [31:0] reversed;
  integer bit_index;

  always @* begin
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      reversed[bit_index] = operand_a[31-bit_index];
    end
  end

  wire [31:0] upper = (fn == `PG_SFN_SRA) ? {32{operand_a[31]}} :
      (fn == `PG_SFN_ROR) ? operand_a : 32'd0;
  wire [31:0] lower = left ? reversed : operand_a;
  wire [63:0] funnel = {upper, lower} >> amount;

  reg [31:0] shifted;

  always @* begin
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      shifted[bit_index] = left ? funnel[31-bit_index] : funnel[bit_index];
    end
  end

  // saturation needs every bit from the field width up to match the sign
  wire [4:0] field_width = saturate_only ? shamt : 5'd31 - amount;
  wire [31:0] field_mask = 32'hFFFF_FFFF << field_width;
  wire [31:0] limit_mask = saturate_only ? field_mask : 32'h8000_0000;
  wire fits = ((operand_a ^ {32{operand_a[31]}}) & field_mask) == 32'd0;
  wire [31:0] limit = operand_a[31] ? limit_mask : ~limit_mask;

  assign result = saturate_only ? (fits ? operand_a : limit) :
      (saturating_left && !fits) ? limit : shifted;
  assign saturated = (saturate_only || saturating_left) && !fits;

endmodule
