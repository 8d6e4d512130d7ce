module pg_start_check (
    input  wire clk,
    input  wire rst_n,
    input  wire clear,
    output wire busy
);

  // no reset, so it keeps its start value until a clear
  reg [3:0] spare_reg;
  reg       busy_reg;

  always @(posedge clk) begin
    if (clear) begin
      spare_reg <= 4'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= spare_reg[3:2] != 2'd0;
    end
  end

  assign busy = busy_reg;

endmodule
