`include "pg_defs.vh"

module pg_secded_enc (
    input  wire [         31:0] data,
    output wire [`PG_ECC_W-1:0] check
);

  // hsiao (39,32) rows: every data column has weight three
  localparam [31:0] ROW0 = 32'h0000_1FFF;
  localparam [31:0] ROW1 = 32'h007F_E00F;
  localparam [31:0] ROW2 = 32'h1F81_E0F0;
  localparam [31:0] ROW3 = 32'h638E_2711;
  localparam [31:0] ROW4 = 32'hACB2_5922;
  localparam [31:0] ROW5 = 32'hD554_8A44;
  localparam [31:0] ROW6 = 32'hFA69_1488;

  assign check[0] = ^(data & ROW0);
  assign check[1] = ^(data & ROW1);
  assign check[2] = ^(data & ROW2);
  assign check[3] = ^(data & ROW3);
  assign check[4] = ^(data & ROW4);
  assign check[5] = ^(data & ROW5);
  assign check[6] = ^(data & ROW6);

endmodule
