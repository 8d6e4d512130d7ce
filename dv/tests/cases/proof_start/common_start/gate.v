module pg_start_check (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       flip,
    input  wire       write,
    input  wire [1:0] write_address,
    input  wire [3:0] write_data,
    input  wire [1:0] read_address,
    output wire       parity,
    output wire [3:0] read_data,
    output wire       valid
);

  // parity, table and read data have no reset
  reg       parity_reg;
  reg [3:0] table_reg     [0:3];
  reg [3:0] read_data_reg;
  reg       valid_reg;

  always @(posedge clk) begin
    parity_reg <= flip ? !parity_reg : parity_reg;
  end

  always @(posedge clk) begin
    if (write) begin
      table_reg[write_address] <= write_data;
    end
    read_data_reg <= table_reg[read_address];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= rst_n;
    end
  end

  assign parity = parity_reg;
  assign read_data = read_data_reg;
  assign valid = valid_reg;

endmodule
