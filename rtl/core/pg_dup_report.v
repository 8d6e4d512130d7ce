`include "pg_defs.vh"

module pg_dup_report #(
    parameter NUM_UNITS = 6
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          halt_enable,
    input  wire [    `PG_DUP_CLEAR_W-1:0] clear,
    input  wire [                   4:0] report_pairs,
    input  wire [                   4:0] report_mismatches,
    input  wire                          report_first_valid,
    input  wire [          `PG_PC_W-1:0] report_first_pc,
    input  wire [                   2:0] report_first_primary,
    input  wire [                   2:0] report_first_duplicate,
    input  wire [ `PG_DUP_OPERATOR_W-1:0] report_first_operator,
    input  wire [       NUM_UNITS*3-1:0] report_suspect,
    input  wire [       NUM_UNITS*3-1:0] report_participants,
    output wire [   `PG_DUP_STATUS_W-1:0] dup_status,
    output wire [                  31:0] dup_pairs,
    output wire [                  31:0] dup_mismatches,
    output wire [                  31:0] dup_record,
    output wire [       NUM_UNITS*3-1:0] dup_suspect,
    output wire [       NUM_UNITS*3-1:0] dup_participants,
    output wire                          dup_event,
    output wire                          halt_request
);

  // placeholder until the report is written
  assign dup_status = {`PG_DUP_STATUS_W{1'b0}};
  assign dup_pairs = 32'd0;
  assign dup_mismatches = 32'd0;
  assign dup_record = 32'd0;
  assign dup_suspect = {NUM_UNITS * 3{1'b0}};
  assign dup_participants = {NUM_UNITS * 3{1'b0}};
  assign dup_event = 1'b0;
  assign halt_request = 1'b0;

endmodule
