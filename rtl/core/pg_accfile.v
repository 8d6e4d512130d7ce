`include "pg_defs.vh"

module pg_accfile #(
    parameter NUM_UNITS = 6,
    parameter NUM_ACC   = `PG_NUM_ACC
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] read_index,
    output wire [    NUM_UNITS*`PG_ACC_W-1:0] read_data,
    input  wire [              NUM_UNITS-1:0] write_enable,
    input  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] write_index,
    input  wire [    NUM_UNITS*`PG_ACC_W-1:0] write_data,
    input  wire [          `PG_ACC_IDX_W-1:0] debug_index,
    output wire [              `PG_ACC_W-1:0] debug_data
);

  wire [NUM_ACC*`PG_ACC_W-1:0] acc_flat;

  genvar a;
  genvar u;
  generate
    for (a = 0; a < NUM_ACC; a = a + 1) begin : g_acc
      localparam [`PG_ACC_IDX_W-1:0] INDEX = a;

      wire    [NUM_UNITS-1:0] hit;
      reg     [`PG_ACC_W-1:0] value;
      reg     [`PG_ACC_W-1:0] value_reg;
      integer                 port;

      for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_port
        assign hit[u] = write_enable[u] && (write_index[u*`PG_ACC_IDX_W+:`PG_ACC_IDX_W] == INDEX);
      end

      always @* begin
        value = {`PG_ACC_W{1'b0}};
        for (port = 0; port < NUM_UNITS; port = port + 1) begin
          value = value | (write_data[port*`PG_ACC_W+:`PG_ACC_W] & {`PG_ACC_W{hit[port]}});
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          value_reg <= {`PG_ACC_W{1'b0}};
        end else if (|hit) begin
          value_reg <= value;
        end
      end

      assign acc_flat[a*`PG_ACC_W+:`PG_ACC_W] = value_reg;
    end

    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_read
      wire [`PG_ACC_IDX_W-1:0] index = read_index[u*`PG_ACC_IDX_W+:`PG_ACC_IDX_W];

      assign read_data[u*`PG_ACC_W+:`PG_ACC_W] = acc_flat[index*`PG_ACC_W+:`PG_ACC_W];
    end
  endgenerate

  assign debug_data = acc_flat[debug_index*`PG_ACC_W+:`PG_ACC_W];

endmodule
