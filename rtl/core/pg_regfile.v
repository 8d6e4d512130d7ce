`include "pg_defs.vh"

module pg_regfile #(
    parameter NUM_UNITS = 6,
    parameter NUM_REGS  = 64
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // indices at or above NUM_REGS never issue, so the top bit is unread with 32 registers
    // verilator lint_off UNUSEDSIGNAL
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] read_a_addr,
    output wire [           NUM_UNITS*32-1:0] read_a_data,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] read_b_addr,
    output wire [           NUM_UNITS*32-1:0] read_b_data,
    input  wire [          `PG_REG_IDX_W-1:0] ctrl_read_addr,
    // verilator lint_on UNUSEDSIGNAL
    output wire [                       31:0] ctrl_read_data,
    input  wire [              NUM_UNITS-1:0] write_enable,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] write_addr,
    input  wire [           NUM_UNITS*32-1:0] write_data,
    input  wire [              NUM_UNITS-1:0] write_load
);

  localparam ADDR_W = $clog2(NUM_REGS);

  wire [NUM_REGS*32-1:0] register_flat;

  // storage and write resolution
  genvar r;
  genvar u;
  generate
    for (r = 0; r < NUM_REGS; r = r + 1) begin : g_reg
      localparam [`PG_REG_IDX_W-1:0] INDEX = r;

      wire    [NUM_UNITS-1:0] hit;
      wire    [NUM_UNITS-1:0] core_hit;
      wire    [NUM_UNITS-1:0] load_hit;
      reg     [         31:0] core_value;
      reg     [         31:0] load_value;
      reg     [         31:0] value_reg;
      integer                 port;

      for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_port
        assign hit[u] = write_enable[u] && (write_addr[u*`PG_REG_IDX_W+:`PG_REG_IDX_W] == INDEX);
        assign core_hit[u] = hit[u] && !write_load[u];
        assign load_hit[u] = hit[u] && write_load[u];
      end

      // a load and a younger non-load may write one register in one cycle, and the non-load wins
      always @* begin
        core_value = 32'd0;
        load_value = 32'd0;
        for (port = 0; port < NUM_UNITS; port = port + 1) begin
          core_value = core_value | (write_data[port*32+:32] & {32{core_hit[port]}});
          load_value = load_value | (write_data[port*32+:32] & {32{load_hit[port]}});
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          value_reg <= 32'd0;
        end else if (|core_hit) begin
          value_reg <= core_value;
        end else if (|load_hit) begin
          value_reg <= load_value;
        end
      end

      assign register_flat[r*32+:32] = value_reg;
    end
  endgenerate

  // read ports
  generate
    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_read
      wire [ADDR_W-1:0] addr_a = read_a_addr[u*`PG_REG_IDX_W+:ADDR_W];
      wire [ADDR_W-1:0] addr_b = read_b_addr[u*`PG_REG_IDX_W+:ADDR_W];

      assign read_a_data[u*32+:32] = register_flat[addr_a*32+:32];
      assign read_b_data[u*32+:32] = register_flat[addr_b*32+:32];
    end
  endgenerate

  wire [ADDR_W-1:0] ctrl_addr = ctrl_read_addr[ADDR_W-1:0];

  assign ctrl_read_data = register_flat[ctrl_addr*32+:32];

endmodule
