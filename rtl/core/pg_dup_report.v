`include "pg_defs.vh"

module pg_dup_report #(
    parameter NUM_UNITS = 6
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          halt_enable,
    input  wire [   `PG_DUP_CLEAR_W-1:0] clear,
    input  wire [                   4:0] report_pairs,
    input  wire [                   4:0] report_mismatches,
    input  wire                          report_first_valid,
    input  wire [          `PG_PC_W-1:0] report_first_pc,
    input  wire [                   2:0] report_first_primary,
    input  wire [                   2:0] report_first_duplicate,
    input  wire [`PG_DUP_OPERATOR_W-1:0] report_first_operator,
    input  wire [       NUM_UNITS*3-1:0] report_suspect,
    input  wire [       NUM_UNITS*3-1:0] report_participants,
    output wire [  `PG_DUP_STATUS_W-1:0] dup_status,
    output wire [                  31:0] dup_pairs,
    output wire [                  31:0] dup_mismatches,
    output wire [                  31:0] dup_record,
    output wire [       NUM_UNITS*3-1:0] dup_suspect,
    output wire [       NUM_UNITS*3-1:0] dup_participants,
    output wire                          dup_event,
    output wire                          halt_request
);

  localparam NU = NUM_UNITS;
  localparam PC_W = `PG_PC_W;
  localparam OPERATOR_W = `PG_DUP_OPERATOR_W;

  wire                  clear_mismatch = clear[`PG_DUP_CLEAR_MISMATCH];
  wire                  clear_halted = clear[`PG_DUP_CLEAR_HALTED];
  wire                  clear_participants = clear[`PG_DUP_CLEAR_PARTICIPANTS];

  reg                   mismatch_reg;
  reg                   halted_reg;
  reg                   event_reg;
  reg  [          31:0] pairs_reg;
  reg  [          31:0] mismatches_reg;
  reg                   record_valid_reg;
  reg  [      PC_W-1:0] record_pc_reg;
  reg  [           2:0] record_primary_reg;
  reg  [           2:0] record_duplicate_reg;
  reg  [OPERATOR_W-1:0] record_operator_reg;
  reg  [      NU*3-1:0] suspect_reg;
  reg  [      NU*3-1:0] participants_reg;

  // a mismatch that meets a host clear is taken as if the flag were already clear
  wire                  take_record = report_first_valid && (!mismatch_reg || clear_mismatch);
  wire                  halt_report = report_first_valid && halt_enable;

  // status flags, hardware set over a host clear
  always @(posedge clk) begin
    if (!rst_n) begin
      mismatch_reg <= 1'b0;
      halted_reg <= 1'b0;
      event_reg <= 1'b0;
    end else begin
      mismatch_reg <= report_first_valid || (mismatch_reg && !clear_mismatch);
      halted_reg <= halt_report || (halted_reg && !clear_halted);
      event_reg <= take_record;
    end
  end

  // counters, wrapping at 32 bits
  always @(posedge clk) begin
    if (!rst_n) begin
      pairs_reg <= 32'd0;
      mismatches_reg <= 32'd0;
    end else begin
      pairs_reg <= pairs_reg + {27'd0, report_pairs};
      mismatches_reg <= mismatches_reg + {27'd0, report_mismatches};
    end
  end

  // first mismatch
  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= 1'b0;
      record_pc_reg <= {PC_W{1'b0}};
      record_primary_reg <= 3'd0;
      record_duplicate_reg <= 3'd0;
      record_operator_reg <= {OPERATOR_W{1'b0}};
    end else if (take_record) begin
      record_valid_reg <= 1'b1;
      record_pc_reg <= report_first_pc;
      record_primary_reg <= report_first_primary;
      record_duplicate_reg <= report_first_duplicate;
      record_operator_reg <= report_first_operator;
    end
  end

  // operator masks
  always @(posedge clk) begin
    if (!rst_n) begin
      suspect_reg <= {(NU * 3) {1'b0}};
      participants_reg <= {(NU * 3) {1'b0}};
    end else begin
      suspect_reg <= (suspect_reg & {(NU * 3) {!clear_mismatch}}) | report_suspect;
      participants_reg <= (participants_reg & {(NU * 3) {!clear_participants}}) |
          report_participants;
    end
  end

  reg [31:0] record;

  always @* begin
    record = 32'd0;
    record[`PG_DUP_RECORD_PC] = record_pc_reg;
    record[`PG_DUP_RECORD_PRIMARY] = record_primary_reg;
    record[`PG_DUP_RECORD_DUPLICATE] = record_duplicate_reg;
    record[`PG_DUP_RECORD_OPERATOR] = record_operator_reg;
    record[`PG_DUP_RECORD_VALID] = record_valid_reg;
  end

  assign dup_status[`PG_DUP_STATUS_MISMATCH] = mismatch_reg;
  assign dup_status[`PG_DUP_STATUS_HALTED] = halted_reg;
  assign dup_pairs = pairs_reg;
  assign dup_mismatches = mismatches_reg;
  assign dup_record = record;
  assign dup_suspect = suspect_reg;
  assign dup_participants = participants_reg;
  assign dup_event = event_reg;

  // straight from the compare's registers, so the halt is not a cycle later than the report
  assign halt_request = halt_report;

endmodule
