`include "pg_defs.vh"

// conditions 1 and 2 of the capability rule, written from the rule, against pg_capability
module pg_capability_formal #(
    parameter int NUM_UNITS = 2,
    parameter logic [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input logic clk,
    input logic [NUM_UNITS*`PG_CLASS_W-1:0] slot_class,
    input logic [NUM_UNITS-1:0] slot_execute,
    input logic [NUM_UNITS-1:0] read_a_valid,
    input logic [NUM_UNITS-1:0] read_b_valid,
    input logic [NUM_UNITS*3-1:0] fmap_op,
    input logic [NUM_UNITS*2-1:0] fmap_mux
);

  localparam int NU = NUM_UNITS;

  logic [NU*NU-1:0] static_capable;
  logic unrepairable;

  pg_capability #(
      .NUM_UNITS(NU),
      .UNIT_OPS (UNIT_OPS)
  ) dut (
      .slot_class    (slot_class),
      .slot_execute  (slot_execute),
      .read_a_valid  (read_a_valid),
      .read_b_valid  (read_b_valid),
      .fmap_op       (fmap_op),
      .fmap_mux      (fmap_mux),
      .static_capable(static_capable),
      .unrepairable  (unrepairable)
  );

  // operations as decode presents them: legal classes in legal slots, operators in the mix
  logic legal;
  always_comb begin
    legal = 1'b1;
    for (int s = 0; s < NU; s++) begin
      logic [2:0] cls;
      cls = slot_class[s*3+:3];
      if (slot_execute[s]) begin
        if (cls == `PG_CLASS_NOP || cls > `PG_CLASS_CTRL) legal = 1'b0;
        if (cls == `PG_CLASS_CTRL && s != 0) legal = 1'b0;
        if (cls == `PG_CLASS_MEM && s < NU - 2) legal = 1'b0;
        if (cls == `PG_CLASS_ALU && !UNIT_OPS[3*s+`PG_OPS_ALU]) legal = 1'b0;
        if (cls == `PG_CLASS_SHIFT && !UNIT_OPS[3*s+`PG_OPS_SHIFT]) legal = 1'b0;
        if (cls == `PG_CLASS_MAC && !UNIT_OPS[3*s+`PG_OPS_MAC]) legal = 1'b0;
        if (cls == `PG_CLASS_CTRL && (read_a_valid[s] || read_b_valid[s])) legal = 1'b0;
      end
    end
  end

  logic [NU*NU-1:0] expected;
  logic expected_unrepairable;
  always_comb begin
    expected = '0;
    expected_unrepairable = 1'b0;
    for (int s = 0; s < NU; s++) begin
      logic [2:0] cls;
      cls = slot_class[s*3+:3];
      for (int u = 0; u < NU; u++) begin
        logic ok;
        case (cls)
          `PG_CLASS_ALU: ok = UNIT_OPS[3*u+`PG_OPS_ALU] && !fmap_op[3*u+`PG_OPS_ALU];
          `PG_CLASS_SHIFT: ok = UNIT_OPS[3*u+`PG_OPS_SHIFT] && !fmap_op[3*u+`PG_OPS_SHIFT];
          `PG_CLASS_MAC: ok = UNIT_OPS[3*u+`PG_OPS_MAC] && !fmap_op[3*u+`PG_OPS_MAC];
          `PG_CLASS_MEM: ok = u >= NU - 2;
          `PG_CLASS_CTRL: ok = u == 0;
          default: ok = 1'b1;
        endcase
        if (read_a_valid[s] && fmap_mux[2*u]) ok = 1'b0;
        if (read_b_valid[s] && fmap_mux[2*u+1]) ok = 1'b0;
        expected[s*NU+u] = ok;
      end
      if (slot_execute[s] && expected[s*NU+:NU] == '0) expected_unrepairable = 1'b1;
    end
  end

  logic capable_ok;
  always_comb begin
    capable_ok = unrepairable == expected_unrepairable;
    for (int s = 0; s < NU; s++)
    if (slot_execute[s] && static_capable[s*NU+:NU] != expected[s*NU+:NU]) capable_ok = 1'b0;
  end

  always @(posedge clk) begin
    assume (legal);
    assert (capable_ok);
  end

endmodule
