module pg_xbar_arbiter #(
    parameter NUM_REQ = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [NUM_REQ-1:0] request,
    input  wire               advance,
    output wire [NUM_REQ-1:0] grant
);

  // mask_reg has a one above the last granted position, so the search
  // starts just past the last winner and wraps to the full request vector
  reg  [NUM_REQ-1:0] mask_reg;

  wire [NUM_REQ-1:0] masked = request & mask_reg;
  wire [NUM_REQ-1:0] search = (|masked) ? masked : request;

  assign grant = search & (~search + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {NUM_REQ{1'b1}};
    end else if (advance && (|grant)) begin
      mask_reg <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
