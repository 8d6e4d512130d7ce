`include "pg_defs.vh"

module pg_secded_dec (
    input  wire [`PG_DTCM_WORD_W-1:0] codeword,
    output wire [               31:0] data,
    output wire                       corrected,
    output wire                       uncorrectable
);

  localparam DATA_WIDTH = 32;

  // same rows as the encoder
  localparam [31:0] ROW0 = 32'h0000_1FFF;
  localparam [31:0] ROW1 = 32'h007F_E00F;
  localparam [31:0] ROW2 = 32'h1F81_E0F0;
  localparam [31:0] ROW3 = 32'h638E_2711;
  localparam [31:0] ROW4 = 32'hACB2_5922;
  localparam [31:0] ROW5 = 32'hD554_8A44;
  localparam [31:0] ROW6 = 32'hFA69_1488;

  wire [DATA_WIDTH-1:0] stored_data;
  wire [ `PG_ECC_W-1:0] stored_check;
  wire [ `PG_ECC_W-1:0] expected_check;
  wire [ `PG_ECC_W-1:0] syndrome;
  wire [DATA_WIDTH-1:0] flip;
  wire [ `PG_ECC_W-1:0] check_flip;

  assign stored_data  = codeword[DATA_WIDTH-1:0];
  assign stored_check = codeword[`PG_DTCM_WORD_W-1:DATA_WIDTH];

  pg_secded_enc u_encode (
      .data (stored_data),
      .check(expected_check)
  );

  assign syndrome = stored_check ^ expected_check;

  // data column match
  genvar i;
  generate
    for (i = 0; i < DATA_WIDTH; i = i + 1) begin : g_column
      assign flip[i] = (syndrome == {ROW6[i], ROW5[i], ROW4[i], ROW3[i], ROW2[i], ROW1[i], ROW0[i]});
    end
  endgenerate

  // check column match, the data is intact
  generate
    for (i = 0; i < `PG_ECC_W; i = i + 1) begin : g_check_column
      assign check_flip[i] = (syndrome == (`PG_ECC_W'd1 << i));
    end
  endgenerate

  assign corrected = (|flip) || (|check_flip);
  assign uncorrectable = (|syndrome) && !corrected;
  assign data = stored_data ^ flip;

endmodule
