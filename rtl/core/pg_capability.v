`include "pg_defs.vh"

module pg_capability #(
    parameter NUM_UNITS = 6,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input  wire [NUM_UNITS*`PG_CLASS_W-1:0] slot_class,
    input  wire [            NUM_UNITS-1:0] slot_execute,
    input  wire [            NUM_UNITS-1:0] read_a_valid,
    input  wire [            NUM_UNITS-1:0] read_b_valid,
    input  wire [          NUM_UNITS*3-1:0] fmap_op,
    input  wire [          NUM_UNITS*2-1:0] fmap_mux,
    output wire [  NUM_UNITS*NUM_UNITS-1:0] static_capable,
    output wire                             unrepairable
);

  localparam NU = NUM_UNITS;

  // healthy operators and muxes of each unit
  wire [NU*`PG_OPS_W-1:0] operator_ok = UNIT_OPS & ~fmap_op;

  wire [NU-1:0] unrepairable_slot;

  genvar s;
  genvar u;
  generate
    for (s = 0; s < NU; s = s + 1) begin : g_slot
      wire [`PG_CLASS_W-1:0] class_field = slot_class[s*`PG_CLASS_W+:`PG_CLASS_W];
      wire needs_alu = (class_field == `PG_CLASS_ALU);
      wire needs_shift = (class_field == `PG_CLASS_SHIFT);
      wire needs_mac = (class_field == `PG_CLASS_MAC);
      wire needs_memory = (class_field == `PG_CLASS_MEM);
      wire needs_control = (class_field == `PG_CLASS_CTRL);

      for (u = 0; u < NU; u = u + 1) begin : g_unit
        localparam LOAD_STORE = (u >= NU - 2);
        localparam CONTROL = (u == 0);

        wire operator_fits = (needs_alu && operator_ok[u*`PG_OPS_W+`PG_OPS_ALU]) ||
                             (needs_shift && operator_ok[u*`PG_OPS_W+`PG_OPS_SHIFT]) ||
                             (needs_mac && operator_ok[u*`PG_OPS_W+`PG_OPS_MAC]) ||
                             (needs_memory && LOAD_STORE) || (needs_control && CONTROL);
        wire muxes_fit = !(read_a_valid[s] && fmap_mux[2*u+`PG_OPERAND_A]) &&
                         !(read_b_valid[s] && fmap_mux[2*u+`PG_OPERAND_B]);

        assign static_capable[s*NU+u] = operator_fits && muxes_fit;
      end

      assign unrepairable_slot[s] = slot_execute[s] && !(|static_capable[s*NU+:NU]);
    end
  endgenerate

  assign unrepairable = |unrepairable_slot;

endmodule
