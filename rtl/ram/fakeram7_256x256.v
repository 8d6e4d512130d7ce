module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  localparam DEPTH = 256;

  reg     [255:0] memory[0:DEPTH-1];
  integer         word;

  // read-first
  // The output is unknown after a cycle with ce_in low, as in the platform's behavioural model,
  // because the macro's views promise no hold and a reader that relied on one would fail here.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      rd_out <= memory[addr_in];
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
    end else begin
      rd_out <= {256{1'bx}};

      // an unknown enable, write enable or address leaves every word that the cycle may have
      // written unknown
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        if (^addr_in !== 1'bx) begin
          memory[addr_in] <= {256{1'bx}};
        end else begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            memory[word] <= {256{1'bx}};
          end
        end
      end
    end
  end

endmodule
