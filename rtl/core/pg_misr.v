`include "pg_defs.vh"

module pg_misr #(
    parameter WIDTH = `PG_MISR_W,
    parameter [WIDTH-1:0] TAPS = `PG_MISR_TAPS
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             enable,
    input  wire [WIDTH-1:0] in,
    output wire [WIDTH-1:0] signature
);

  reg [WIDTH-1:0] signature_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      signature_reg <= {WIDTH{1'b0}};
    end else if (enable) begin
      signature_reg <= {signature_reg[WIDTH-2:0], 1'b0} ^
          (signature_reg[WIDTH-1] ? TAPS : {WIDTH{1'b0}}) ^ in;
    end
  end

  assign signature = signature_reg;

endmodule
