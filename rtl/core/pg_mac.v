`include "pg_defs.vh"

module pg_mac (
    input  wire [          2:0] fn,
    input  wire [         31:0] operand_a,
    input  wire [         31:0] operand_b,
    output wire [         31:0] product,
    input  wire [`PG_ACC_W-1:0] accumulator,
    input  wire                 clear,
    input  wire                 subtract,
    input  wire [         31:0] term,
    input  wire                 term_signed,
    output wire [`PG_ACC_W-1:0] accumulate
);

  localparam EXTEND_W = `PG_ACC_W - 32;

  // multiply, ex1
  wire               is_signed = !fn[`PG_MFN_UNSIGNED];
  wire        [15:0] half_a = fn[`PG_MFN_HI_A] ? operand_a[31:16] : operand_a[15:0];
  wire        [15:0] half_b = fn[`PG_MFN_HI_B] ? operand_b[31:16] : operand_b[15:0];
  wire signed [16:0] factor_a = {is_signed & half_a[15], half_a};
  wire signed [16:0] factor_b = {is_signed & half_b[15], half_b};
  // the two top product bits only repeat bit 31 or are zero, so they are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire signed [33:0] full_product = factor_a * factor_b;
  // verilator lint_on UNUSEDSIGNAL

  assign product = full_product[31:0];

  // accumulate, ex2
  wire [`PG_ACC_W-1:0] addend = clear ? {`PG_ACC_W{1'b0}} : accumulator;
  wire [`PG_ACC_W-1:0] extended = {{EXTEND_W{term_signed & term[31]}}, term};
  wire [`PG_ACC_W-1:0] operand = subtract ? ~extended : extended;

  assign accumulate = addend + operand + {{(`PG_ACC_W - 1) {1'b0}}, subtract};

endmodule
