`include "pg_defs.vh"

module pg_dup_compare #(
    parameter NUM_UNITS = 6
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     hold,
    input  wire [                    NUM_UNITS-1:0] rr_dup_valid,
    input  wire [                  NUM_UNITS*3-1:0] rr_dup_primary,
    input  wire [         NUM_UNITS*`PG_CLASS_W-1:0] rr_class,
    input  wire [                     `PG_PC_W-1:0] rr_pc,
    input  wire [    NUM_UNITS*`PG_DUP_CHECK_W-1:0] check_value,
    input  wire [NUM_UNITS*`PG_DUP_MAC_CHECK_W-1:0] mac_check_value,
    output wire [                              4:0] report_pairs,
    output wire [                              4:0] report_mismatches,
    output wire                                     report_first_valid,
    output wire [                     `PG_PC_W-1:0] report_first_pc,
    output wire [                              2:0] report_first_primary,
    output wire [                              2:0] report_first_duplicate,
    output wire [            `PG_DUP_OPERATOR_W-1:0] report_first_operator,
    output wire [                  NUM_UNITS*3-1:0] report_suspect,
    output wire [                  NUM_UNITS*3-1:0] report_participants
);

  // placeholder until the compare is written
  assign report_pairs = 5'd0;
  assign report_mismatches = 5'd0;
  assign report_first_valid = 1'b0;
  assign report_first_pc = {`PG_PC_W{1'b0}};
  assign report_first_primary = 3'd0;
  assign report_first_duplicate = 3'd0;
  assign report_first_operator = {`PG_DUP_OPERATOR_W{1'b0}};
  assign report_suspect = {NUM_UNITS * 3{1'b0}};
  assign report_participants = {NUM_UNITS * 3{1'b0}};

endmodule
