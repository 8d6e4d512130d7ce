`include "pg_defs.vh"

module pg_decode_checker #(
    parameter int NUM_UNITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic route_first,
    input logic route_step,
    input logic split,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_select,
    input logic [NUM_UNITS-1:0] id_mfsr,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] id_slot,
    input logic [31:0] sr_cycles,
    input logic [NUM_UNITS*32-1:0] issue_imm
);

  localparam int NU = NUM_UNITS;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // cycle count of the bundle's first issue cycle
  logic [31:0] first_cycles_reg;

  always_ff @(posedge clk) begin
    if (route_first) first_cycles_reg <= sr_cycles;
  end

  // lanes that issue an MFSR of CYCLE in this cycle
  logic [NU-1:0] cycle_lane;
  logic [NU-1:0] cycle_slot;

  always_comb begin
    for (int slot = 0; slot < NU; slot++)
      cycle_slot[slot] = id_mfsr[slot] && (id_slot[slot*`PG_SLOT_W+10+:6] == `PG_SR_CYCLE);
    cycle_lane = '0;
    for (int lane = 0; lane < NU; lane++)
    for (int slot = 0; slot < NU; slot++) if (unit_select[lane*NU+slot] && cycle_slot[slot]) cycle_lane[lane] = 1'b1;
  end

  // every MFSR of CYCLE in a bundle returns the count of its first issue cycle
  for (genvar lane = 0; lane < NU; lane++) begin : g_lane
    a_mfsr_cycle_of_first_issue :
    assert property (route_step && cycle_lane[lane] |=> issue_imm[lane*32+:32] == first_cycles_reg)
    else $error("decode: MFSR of CYCLE on unit %0d issues 0x%08h, the first issue cycle's count is 0x%08h",
                lane, $sampled(issue_imm[lane*32+:32]), $sampled(first_cycles_reg));
  end

  c_mfsr_cycle_delayed :
  cover property (route_step && split && (|cycle_lane));

endmodule

bind pg_decode pg_decode_checker #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_decode_checker (
    .clk(clk),
    .rst_n(rst_n),
    .route_first(route_first),
    .route_step(route_step),
    .split(split),
    .unit_select(unit_select),
    .id_mfsr(id_mfsr_reg),
    .id_slot(id_slot_reg),
    .sr_cycles(sr_cycles),
    .issue_imm(issue_imm)
);
