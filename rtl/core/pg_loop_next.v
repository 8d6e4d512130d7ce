`include "pg_defs.vh"

module pg_loop_next (
    input  wire [  `PG_PC_W-1:0] address,
    input  wire [           1:0] active,
    input  wire [2*`PG_PC_W-1:0] start,
    input  wire [2*`PG_PC_W-1:0] finish,
    input  wire [          31:0] count,
    output reg  [  `PG_PC_W-1:0] next_address,
    output reg  [           1:0] active_next,
    output reg  [          31:0] count_next
);

  wire [`PG_PC_W-1:0] outer_start = start[`PG_PC_W-1:0];
  wire [`PG_PC_W-1:0] inner_start = start[2*`PG_PC_W-1:`PG_PC_W];
  wire [15:0] outer_count = count[15:0];
  wire [15:0] inner_count = count[31:16];

  wire inner_end = active[1] && (address == finish[2*`PG_PC_W-1:`PG_PC_W]);
  wire outer_end = active[0] && (address == finish[`PG_PC_W-1:0]);
  wire inner_again = |inner_count[15:1];
  wire outer_again = |outer_count[15:1];

  // inner level first, then the outer level for the same address
  always @* begin
    next_address = address + 1'b1;
    active_next  = active;
    count_next   = count;
    if (inner_end && inner_again) begin
      next_address = inner_start;
      count_next[31:16] = inner_count - 1'b1;
    end else begin
      if (inner_end) begin
        active_next[1] = 1'b0;
      end
      if (outer_end && outer_again) begin
        next_address = outer_start;
        count_next[15:0] = outer_count - 1'b1;
      end else if (outer_end) begin
        active_next[0] = 1'b0;
      end
    end
  end

endmodule
