`include "pg_defs.vh"

module pg_dup_choice_checker #(
    parameter int NUM_UNITS = 6,
    parameter int DUP_EPOCH = `PG_DUP_EPOCH
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic first,
    input logic [NUM_UNITS*`PG_CLASS_W-1:0] slot_class,
    input logic [NUM_UNITS-1:0] slot_idle,
    input logic [NUM_UNITS*NUM_UNITS-1:0] static_capable,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_capable,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_select,
    input logic [NUM_UNITS-1:0] dup_valid,
    input logic [NUM_UNITS*NUM_UNITS-1:0] dup_select,
    input logic [NUM_UNITS*3-1:0] dup_primary
);

  localparam int NU = NUM_UNITS;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // rotation from the first cycle after reset
  int epoch;
  int rotation;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= 0;
      rotation <= 0;
    end else if (epoch == DUP_EPOCH - 1) begin
      epoch <= 0;
      rotation <= (rotation == NU - 1) ? 0 : rotation + 1;
    end else begin
      epoch <= epoch + 1;
    end
  end

  // the choice rule for every unit
  logic [NU-1:0] candidate;
  logic [NU-1:0] expected_valid;
  int expected_primary[NU];

  always_comb begin
    for (int s = 0; s < NU; s++)
    candidate[s] = slot_class[s*3+:3] inside {`PG_CLASS_ALU, `PG_CLASS_SHIFT, `PG_CLASS_MAC};
    expected_valid = '0;
    for (int u = 0; u < NU; u++) begin
      int pick;
      pick = -1;
      for (int step = NU - 1; step >= 0; step--)
      if (candidate[(rotation+u+step)%NU] && static_capable[((rotation+u+step)%NU)*NU+u])
        pick = (rotation + u + step) % NU;
      expected_primary[u] = pick;
      if (enable && first && slot_idle[u] && unit_select[u*NU+:NU] == '0 && pick >= 0)
        expected_valid[u] = unit_select[pick*NU+pick] && unit_capable[pick*NU+u];
    end
  end

  for (genvar u = 0; u < NU; u++) begin : g_unit
    logic [2:0] primary;
    assign primary = dup_primary[u*3+:3];

    a_dup_only_in_first_enabled :
    assert property (dup_valid[u] |-> enable && first)
    else $error("dup choice: unit %0d copies outside a first issue cycle with ENABLE", u);

    a_dup_on_idle_unit :
    assert property (dup_valid[u] |-> slot_idle[u] && unit_select[u*NU+:NU] == '0)
    else $error("dup choice: unit %0d copies but is not idle or takes a primary", u);

    a_dup_select_matches :
    assert property (dup_select[u*NU+:NU] == (dup_valid[u] ? NU'(1) << primary : NU'(0)))
    else $error("dup choice: unit %0d select and primary %0d disagree", u, $sampled(primary));

    a_dup_of_candidate :
    assert property (dup_valid[u] |-> int'(primary) < NU && int'(primary) != u &&
                     candidate[primary] && unit_select[primary*NU+primary])
    else $error("dup choice: unit %0d copies slot %0d, not a primary on its own unit", u,
                $sampled(primary));

    a_dup_capable :
    assert property (dup_valid[u] |-> static_capable[primary*NU+u] && unit_capable[primary*NU+u])
    else $error("dup choice: unit %0d cannot run slot %0d", u, $sampled(primary));

    a_dup_as_rule :
    assert property (dup_valid[u] == expected_valid[u] &&
                     (!dup_valid[u] || int'(primary) == expected_primary[u]))
    else $error("dup choice: unit %0d gives %b/%0d, the rule %b/%0d", u, $sampled(dup_valid[u]),
                $sampled(primary), $sampled(expected_valid[u]), $sampled(expected_primary[u]));
  end

endmodule

bind pg_dup_choice pg_dup_choice_checker #(
    .NUM_UNITS(NUM_UNITS),
    .DUP_EPOCH(DUP_EPOCH)
) u_pg_dup_choice_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .first         (first),
    .slot_class    (slot_class),
    .slot_idle     (slot_idle),
    .static_capable(static_capable),
    .unit_capable  (unit_capable),
    .unit_select   (unit_select),
    .dup_valid     (dup_valid),
    .dup_select    (dup_select),
    .dup_primary   (dup_primary)
);
