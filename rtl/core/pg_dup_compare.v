`include "pg_defs.vh"

module pg_dup_compare #(
    parameter NUM_UNITS = 6
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     hold,
    input  wire [                    NUM_UNITS-1:0] rr_dup_valid,
    input  wire [                  NUM_UNITS*3-1:0] rr_dup_primary,
    input  wire [        NUM_UNITS*`PG_CLASS_W-1:0] rr_class,
    input  wire [                     `PG_PC_W-1:0] rr_pc,
    input  wire [    NUM_UNITS*`PG_DUP_CHECK_W-1:0] check_value,
    input  wire [NUM_UNITS*`PG_DUP_MAC_CHECK_W-1:0] mac_check_value,
    output wire [                              4:0] report_pairs,
    output wire [                              4:0] report_mismatches,
    output wire                                     report_first_valid,
    output wire [                     `PG_PC_W-1:0] report_first_pc,
    output wire [                              2:0] report_first_primary,
    output wire [                              2:0] report_first_duplicate,
    output wire [           `PG_DUP_OPERATOR_W-1:0] report_first_operator,
    output wire [                  NUM_UNITS*3-1:0] report_suspect,
    output wire [                  NUM_UNITS*3-1:0] report_participants
);

  localparam NU = NUM_UNITS;
  localparam CLASS_W = `PG_CLASS_W;
  localparam CHECK_W = `PG_DUP_CHECK_W;
  localparam MAC_CHECK_W = `PG_DUP_MAC_CHECK_W;
  localparam OPERATOR_W = `PG_DUP_OPERATOR_W;
  localparam PC_W = `PG_PC_W;

  localparam [OPERATOR_W-1:0] OPERATOR_ALU = `PG_OPERATOR_ALU;
  localparam [OPERATOR_W-1:0] OPERATOR_SHIFT = `PG_OPERATOR_SHIFT;
  localparam [OPERATOR_W-1:0] OPERATOR_MAC = `PG_OPERATOR_MAC;

  // pairs entering from rr, by class
  wire [NU-1:0] rr_pair;
  wire [NU-1:0] rr_shift;
  wire [NU-1:0] rr_mac;

  genvar lane;
  generate
    for (lane = 0; lane < NU; lane = lane + 1) begin : g_class
      wire [CLASS_W-1:0] lane_class = rr_class[lane*CLASS_W+:CLASS_W];

      assign rr_shift[lane] = lane_class == `PG_CLASS_SHIFT;
      assign rr_mac[lane] = lane_class == `PG_CLASS_MAC;
      assign rr_pair[lane] = rr_dup_valid[lane] &&
          ((lane_class == `PG_CLASS_ALU) || rr_shift[lane] || rr_mac[lane]);
    end
  endgenerate

  // pair pipeline, frozen by hold like the units
  reg [  NU-1:0] ex1_pair_reg;
  reg [  NU-1:0] ex1_shift_reg;
  reg [  NU-1:0] ex1_mac_reg;
  reg [NU*3-1:0] ex1_primary_reg;
  reg [PC_W-1:0] ex1_pc_reg;
  reg [  NU-1:0] ex2_pair_reg;
  reg [  NU-1:0] ex2_shift_reg;
  reg [  NU-1:0] ex2_mac_reg;
  reg [NU*3-1:0] ex2_primary_reg;
  reg [PC_W-1:0] ex2_pc_reg;
  reg [  NU-1:0] ex3_pair_reg;
  reg [NU*3-1:0] ex3_primary_reg;
  reg [PC_W-1:0] ex3_pc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex1_pair_reg <= {NU{1'b0}};
      ex1_shift_reg <= {NU{1'b0}};
      ex1_mac_reg <= {NU{1'b0}};
      ex1_primary_reg <= {(NU * 3) {1'b0}};
      ex1_pc_reg <= {PC_W{1'b0}};
      ex2_pair_reg <= {NU{1'b0}};
      ex2_shift_reg <= {NU{1'b0}};
      ex2_mac_reg <= {NU{1'b0}};
      ex2_primary_reg <= {(NU * 3) {1'b0}};
      ex2_pc_reg <= {PC_W{1'b0}};
      ex3_pair_reg <= {NU{1'b0}};
      ex3_primary_reg <= {(NU * 3) {1'b0}};
      ex3_pc_reg <= {PC_W{1'b0}};
    end else if (!hold) begin
      ex1_pair_reg <= rr_pair;
      ex1_shift_reg <= rr_shift;
      ex1_mac_reg <= rr_mac;
      ex1_primary_reg <= rr_dup_primary;
      ex1_pc_reg <= rr_pc;
      ex2_pair_reg <= ex1_pair_reg & ~ex1_mac_reg;
      ex2_shift_reg <= ex1_shift_reg;
      ex2_mac_reg <= ex1_pair_reg & ex1_mac_reg;
      ex2_primary_reg <= ex1_primary_reg;
      ex2_pc_reg <= ex1_pc_reg;
      ex3_pair_reg <= ex2_mac_reg;
      ex3_primary_reg <= ex2_primary_reg;
      ex3_pc_reg <= ex2_pc_reg;
    end
  end

  // compare of each duplicate lane with its primary's register
  wire [NU-1:0] ex2_mismatch;
  wire [NU-1:0] ex3_mismatch;

  generate
    for (lane = 0; lane < NU; lane = lane + 1) begin : g_compare
      wire [2:0] ex2_primary = ex2_primary_reg[lane*3+:3];
      wire [2:0] ex3_primary = ex3_primary_reg[lane*3+:3];
      reg [CHECK_W-1:0] primary_check;
      reg [MAC_CHECK_W-1:0] primary_mac_check;
      integer source;

      always @* begin
        primary_check = {CHECK_W{1'b0}};
        primary_mac_check = {MAC_CHECK_W{1'b0}};
        for (source = 0; source < NU; source = source + 1) begin
          if (ex2_primary == source[2:0]) begin
            primary_check = primary_check | check_value[source*CHECK_W+:CHECK_W];
          end
          if (ex3_primary == source[2:0]) begin
            primary_mac_check = primary_mac_check | mac_check_value[source*MAC_CHECK_W+:MAC_CHECK_W];
          end
        end
      end

      assign ex2_mismatch[lane] = ex2_pair_reg[lane] &&
          (check_value[lane*CHECK_W+:CHECK_W] != primary_check);
      assign ex3_mismatch[lane] = ex3_pair_reg[lane] &&
          (mac_check_value[lane*MAC_CHECK_W+:MAC_CHECK_W] != primary_mac_check);
    end
  endgenerate

  // counts, first mismatch and operator masks of the cycle
  reg     [           4:0] pair_count;
  reg     [           4:0] mismatch_count;
  reg                      first_valid;
  reg     [      PC_W-1:0] first_pc;
  reg     [           2:0] first_primary;
  reg     [           2:0] first_duplicate;
  reg     [OPERATOR_W-1:0] first_operator;
  reg     [      NU*3-1:0] suspect;
  reg     [      NU*3-1:0] participants;
  integer                  pair_lane;
  integer                  unit;

  always @* begin
    pair_count = 5'd0;
    mismatch_count = 5'd0;
    for (pair_lane = 0; pair_lane < NU; pair_lane = pair_lane + 1) begin
      pair_count = pair_count + {4'd0, ex2_pair_reg[pair_lane]} + {4'd0, ex3_pair_reg[pair_lane]};
      mismatch_count = mismatch_count + {4'd0, ex2_mismatch[pair_lane]} +
          {4'd0, ex3_mismatch[pair_lane]};
    end
  end

  // a mac pair in ex3 belongs to an older bundle, so it goes first, then the lower lane
  always @* begin
    first_valid = 1'b0;
    first_pc = {PC_W{1'b0}};
    first_primary = 3'd0;
    first_duplicate = 3'd0;
    first_operator = OPERATOR_ALU;
    for (pair_lane = NU - 1; pair_lane >= 0; pair_lane = pair_lane - 1) begin
      if (ex2_mismatch[pair_lane]) begin
        first_valid = 1'b1;
        first_pc = ex2_pc_reg;
        first_primary = ex2_primary_reg[pair_lane*3+:3];
        first_duplicate = pair_lane[2:0];
        first_operator = ex2_shift_reg[pair_lane] ? OPERATOR_SHIFT : OPERATOR_ALU;
      end
    end
    for (pair_lane = NU - 1; pair_lane >= 0; pair_lane = pair_lane - 1) begin
      if (ex3_mismatch[pair_lane]) begin
        first_valid = 1'b1;
        first_pc = ex3_pc_reg;
        first_primary = ex3_primary_reg[pair_lane*3+:3];
        first_duplicate = pair_lane[2:0];
        first_operator = OPERATOR_MAC;
      end
    end
  end

  // both units of a pair, in the fault-map operator layout
  always @* begin
    suspect = {(NU * 3) {1'b0}};
    participants = {(NU * 3) {1'b0}};
    for (pair_lane = 0; pair_lane < NU; pair_lane = pair_lane + 1) begin
      for (unit = 0; unit < NU; unit = unit + 1) begin
        if ((pair_lane == unit) || (ex2_primary_reg[pair_lane*3+:3] == unit[2:0])) begin
          if (ex2_shift_reg[pair_lane]) begin
            participants[unit*3+`PG_OPERATOR_SHIFT] =
                participants[unit*3+`PG_OPERATOR_SHIFT] | ex2_pair_reg[pair_lane];
            suspect[unit*3+`PG_OPERATOR_SHIFT] =
                suspect[unit*3+`PG_OPERATOR_SHIFT] | ex2_mismatch[pair_lane];
          end else begin
            participants[unit*3+`PG_OPERATOR_ALU] =
                participants[unit*3+`PG_OPERATOR_ALU] | ex2_pair_reg[pair_lane];
            suspect[unit*3+`PG_OPERATOR_ALU] =
                suspect[unit*3+`PG_OPERATOR_ALU] | ex2_mismatch[pair_lane];
          end
        end
        if ((pair_lane == unit) || (ex3_primary_reg[pair_lane*3+:3] == unit[2:0])) begin
          participants[unit*3+`PG_OPERATOR_MAC] =
              participants[unit*3+`PG_OPERATOR_MAC] | ex3_pair_reg[pair_lane];
          suspect[unit*3+`PG_OPERATOR_MAC] =
              suspect[unit*3+`PG_OPERATOR_MAC] | ex3_mismatch[pair_lane];
        end
      end
    end
  end

  // Registered only at an edge without hold, because a held pair stays in its compare stage
  // and would otherwise be reported again in the next cycle.
  reg [           4:0] report_pairs_reg;
  reg [           4:0] report_mismatches_reg;
  reg                  report_first_valid_reg;
  reg [      PC_W-1:0] report_first_pc_reg;
  reg [           2:0] report_first_primary_reg;
  reg [           2:0] report_first_duplicate_reg;
  reg [OPERATOR_W-1:0] report_first_operator_reg;
  reg [      NU*3-1:0] report_suspect_reg;
  reg [      NU*3-1:0] report_participants_reg;

  always @(posedge clk) begin
    if (!rst_n || hold) begin
      report_pairs_reg <= 5'd0;
      report_mismatches_reg <= 5'd0;
      report_first_valid_reg <= 1'b0;
      report_first_pc_reg <= {PC_W{1'b0}};
      report_first_primary_reg <= 3'd0;
      report_first_duplicate_reg <= 3'd0;
      report_first_operator_reg <= OPERATOR_ALU;
      report_suspect_reg <= {(NU * 3) {1'b0}};
      report_participants_reg <= {(NU * 3) {1'b0}};
    end else begin
      report_pairs_reg <= pair_count;
      report_mismatches_reg <= mismatch_count;
      report_first_valid_reg <= first_valid;
      report_first_pc_reg <= first_pc;
      report_first_primary_reg <= first_primary;
      report_first_duplicate_reg <= first_duplicate;
      report_first_operator_reg <= first_operator;
      report_suspect_reg <= suspect;
      report_participants_reg <= participants;
    end
  end

  assign report_pairs = report_pairs_reg;
  assign report_mismatches = report_mismatches_reg;
  assign report_first_valid = report_first_valid_reg;
  assign report_first_pc = report_first_pc_reg;
  assign report_first_primary = report_first_primary_reg;
  assign report_first_duplicate = report_first_duplicate_reg;
  assign report_first_operator = report_first_operator_reg;
  assign report_suspect = report_suspect_reg;
  assign report_participants = report_participants_reg;

endmodule
