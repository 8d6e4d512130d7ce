`include "pg_defs.vh"

// free environment of the duplicate choice, checked against the choice rule written again here.
// CHECK 0: placement of each duplicate, 1: the exact choice, 2: covers
module pg_dup_choice_formal #(
    parameter int NUM_UNITS = 2,
    parameter int DUP_EPOCH = 3,
    parameter int CHECK = 0
) (
    input logic clk,
    input logic reset,
    input logic enable,
    input logic first,
    input logic [NUM_UNITS*`PG_CLASS_W-1:0] slot_class,
    input logic [NUM_UNITS-1:0] slot_idle,
    input logic [NUM_UNITS*NUM_UNITS-1:0] static_capable,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_capable,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_select
);

  localparam int NU = NUM_UNITS;
  localparam int EpochWidth = $clog2(DUP_EPOCH + 1);
  localparam int UnitWidth = $clog2(NU + 1);

  logic rst_n;
  logic [NU-1:0] dup_valid;
  logic [NU*NU-1:0] dup_select;
  logic [NU*3-1:0] dup_primary;

  pg_dup_choice #(
      .NUM_UNITS(NU),
      .DUP_EPOCH(DUP_EPOCH)
  ) dut (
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

  // reset in the first cycle, and again at any time
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset;

  // rotation: floor(c / DUP_EPOCH) mod NUM_UNITS, with c counted from the first cycle after reset
  logic [EpochWidth-1:0] epoch_reg;
  logic [ UnitWidth-1:0] rotation_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= '0;
      rotation_reg <= '0;
    end else if (epoch_reg == EpochWidth'(DUP_EPOCH - 1)) begin
      epoch_reg <= '0;
      rotation_reg <= (rotation_reg == UnitWidth'(NU - 1)) ? '0 : rotation_reg + 1'b1;
    end else begin
      epoch_reg <= epoch_reg + 1'b1;
    end
  end

  // the rule for every unit
  logic [  NU-1:0] candidate;
  logic [  NU-1:0] expected_valid;
  logic [  NU-1:0] picked;
  logic [  NU-1:0] refused;
  logic [NU*3-1:0] expected_primary;

  always_comb begin
    for (int s = 0; s < NU; s++) begin
      logic [2:0] cls;
      cls = slot_class[s*3+:3];
      candidate[s] = cls == `PG_CLASS_ALU || cls == `PG_CLASS_SHIFT || cls == `PG_CLASS_MAC;
    end
    expected_valid = '0;
    picked = '0;
    refused = '0;
    expected_primary = '0;
    for (int u = 0; u < NU; u++) begin
      int start;
      int pick;
      start = int'(rotation_reg) + u;
      if (start >= NU) start -= NU;
      pick = -1;
      for (int step = NU - 1; step >= 0; step--) begin
        int s;
        s = start + step;
        if (s >= NU) s -= NU;
        if (candidate[s] && static_capable[s*NU+u]) pick = s;
      end
      if (enable && first && slot_idle[u] && unit_select[u*NU+:NU] == '0 && pick >= 0) begin
        picked[u] = 1'b1;
        expected_primary[u*3+:3] = 3'(pick);
        if (unit_select[pick*NU+pick] && unit_capable[pick*NU+u]) expected_valid[u] = 1'b1;
        else refused[u] = 1'b1;
      end
    end
  end

  // placement: a duplicate sits on an idle unit that no primary uses, copies a candidate that
  // issues on its own unit in this cycle, and the unit can run it
  logic place_ok;
  always_comb begin
    place_ok = 1'b1;
    for (int u = 0; u < NU; u++) begin
      logic [2:0] s;
      logic [NU-1:0] row;
      s   = dup_primary[u*3+:3];
      row = dup_select[u*NU+:NU];
      if (!dup_valid[u] && row != '0) place_ok = 1'b0;
      if (dup_valid[u]) begin
        if (!enable || !first) place_ok = 1'b0;
        if (!slot_idle[u] || unit_select[u*NU+:NU] != '0) place_ok = 1'b0;
        if (int'(s) >= NU || int'(s) == u) place_ok = 1'b0;
        else begin
          if (row != NU'(1) << s) place_ok = 1'b0;
          if (!candidate[s]) place_ok = 1'b0;
          if (!unit_select[int'(s)*NU+int'(s)]) place_ok = 1'b0;
          if (!static_capable[int'(s)*NU+u] || !unit_capable[int'(s)*NU+u]) place_ok = 1'b0;
        end
      end
    end
  end

  // the exact check also asserts that the choice's own epoch count and rotation are the rule's,
  // which PDR needs as a lemma at the full epoch length
  logic exact_ok;
  always_comb begin
    exact_ok = dup_valid == expected_valid && int'(dut.epoch_count_reg) == int'(epoch_reg) &&
        int'(dut.rotation_reg) == int'(rotation_reg);
    for (int u = 0; u < NU; u++)
    if (expected_valid[u] && dup_primary[u*3+:3] != expected_primary[u*3+:3]) exact_ok = 1'b0;
  end

  // two units that copy one slot
  logic shared;
  always_comb begin
    shared = 1'b0;
    for (int u = 0; u < NU; u++)
    for (int v = 0; v < u; v++)
    if (dup_valid[u] && dup_valid[v] && dup_primary[u*3+:3] == dup_primary[v*3+:3]) shared = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (CHECK == 0) assert (place_ok);
      if (CHECK == 1) assert (exact_ok);
      if (CHECK == 2) begin
        cover (dup_valid != '0 && rotation_reg != '0);
        cover (refused != '0);
        if (NU > 2) cover (shared);
        cover (dup_valid[0] && rotation_reg == UnitWidth'(NU - 1) &&
               epoch_reg == EpochWidth'(DUP_EPOCH - 1));
      end
    end
  end

endmodule
