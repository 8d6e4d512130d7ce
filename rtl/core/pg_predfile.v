`include "pg_defs.vh"

module pg_predfile #(
    parameter NUM_UNITS = 6
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [               NUM_UNITS-1:0] write_enable,
    input  wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] write_index,
    input  wire [               NUM_UNITS-1:0] write_value,
    output wire [           `PG_NUM_PREDS-1:0] pred_state
);

  reg [`PG_NUM_PREDS-1:1] pred_reg;

  genvar i;
  generate
    for (i = 1; i < `PG_NUM_PREDS; i = i + 1) begin : g_pred
      localparam [`PG_PRED_IDX_W-1:0] INDEX = i;

      wire    [NUM_UNITS-1:0] hit;
      reg                     value;
      integer                 port;

      always @* begin
        value = 1'b0;
        for (port = 0; port < NUM_UNITS; port = port + 1) begin
          value = value | (write_value[port] & hit[port]);
        end
      end

      genvar u;
      for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_port
        assign hit[u] = write_enable[u] && (write_index[u*`PG_PRED_IDX_W+:`PG_PRED_IDX_W] == INDEX);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pred_reg[i] <= 1'b0;
        end else if (|hit) begin
          pred_reg[i] <= value;
        end
      end
    end
  endgenerate

  // p0 reads as one
  assign pred_state = {pred_reg, 1'b1};

endmodule
