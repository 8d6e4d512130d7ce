`include "pg_defs.vh"

module pg_cover_dup #(
    parameter NUM_UNITS = 6
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            hold,
    input logic                            enable,
    input logic                            core_halted,
    input logic [           NUM_UNITS-1:0] issue_dup_valid,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input logic                            epoch_end,
    input logic [           NUM_UNITS-1:0] refused_path,
    input logic [           NUM_UNITS-1:0] refused_load,
    input logic                            report_mismatch,
    input logic [                     2:0] report_classes,
    input logic                            report_race,
    input logic                            pairs_in_flight,
    input logic                            compare_held
);

  logic [2:0] duplicate_classes;

  always_comb begin
    duplicate_classes = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++)
    if (issue_dup_valid[unit])
      case (issue_slot[`PG_SLOT_W*unit+29+:3])
        `PG_CLASS_ALU: duplicate_classes[`PG_OPERATOR_ALU] = 1'b1;
        `PG_CLASS_SHIFT: duplicate_classes[`PG_OPERATOR_SHIFT] = 1'b1;
        `PG_CLASS_MAC: duplicate_classes[`PG_OPERATOR_MAC] = 1'b1;
        default: ;
      endcase
  end

  // duplicates issued
  c_duplicate_alu :
  cover property (@(posedge clk) disable iff (!rst_n) duplicate_classes[`PG_OPERATOR_ALU]);
  c_duplicate_shift :
  cover property (@(posedge clk) disable iff (!rst_n) duplicate_classes[`PG_OPERATOR_SHIFT]);
  c_duplicate_mac :
  cover property (@(posedge clk) disable iff (!rst_n) duplicate_classes[`PG_OPERATOR_MAC]);

  // mismatches reported, one class in the report cycle
  c_mismatch_alu :
  cover property (@(posedge clk) disable iff (!rst_n) report_mismatch && report_classes == 3'b001);
  c_mismatch_shift :
  cover property (@(posedge clk) disable iff (!rst_n) report_mismatch && report_classes == 3'b010);
  c_mismatch_mac :
  cover property (@(posedge clk) disable iff (!rst_n) report_mismatch && report_classes == 3'b100);
  c_clear_race :
  cover property (@(posedge clk) disable iff (!rst_n) report_race);

  // rotation and refused picks
  c_epoch_advance :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_end && enable && !core_halted);
  c_refused_path :
  cover property (@(posedge clk) disable iff (!rst_n) refused_path != '0);
  c_refused_load :
  cover property (@(posedge clk) disable iff (!rst_n) refused_load != '0);

  // holds over pairs in flight
  c_duplicate_held :
  cover property (@(posedge clk) disable iff (!rst_n) hold && pairs_in_flight);
  c_compare_held :
  cover property (@(posedge clk) disable iff (!rst_n) compare_held);

endmodule

bind pg_core pg_cover_dup #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_cover_dup (
    .clk            (clk),
    .rst_n          (rst_n),
    .hold           (hold),
    .enable         (dup_ctrl[`PG_DUP_CTRL_ENABLE] && !test_mode),
    .core_halted    (core_halted),
    .issue_dup_valid(issue_dup_valid),
    .issue_slot     (issue_slot),
    .epoch_end      (u_dup_checker.epoch_end),
    .refused_path   (u_dup_checker.refused_path),
    .refused_load   (u_dup_checker.refused_load),
    .report_mismatch(u_dup_checker.report_mismatch),
    .report_classes (u_dup_checker.report_classes),
    .report_race    (u_dup_checker.report_race),
    .pairs_in_flight(u_dup_checker.pairs_in_flight),
    .compare_held   (hold && u_dup_checker.compare_count != 0)
);
