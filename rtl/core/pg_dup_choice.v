`include "pg_defs.vh"

module pg_dup_choice #(
    parameter NUM_UNITS = 6,
    parameter DUP_EPOCH = `PG_DUP_EPOCH
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             enable,
    input  wire                             first,
    input  wire [NUM_UNITS*`PG_CLASS_W-1:0] slot_class,
    input  wire [            NUM_UNITS-1:0] slot_idle,
    input  wire [  NUM_UNITS*NUM_UNITS-1:0] static_capable,
    input  wire [  NUM_UNITS*NUM_UNITS-1:0] unit_capable,
    input  wire [  NUM_UNITS*NUM_UNITS-1:0] unit_select,
    output wire [            NUM_UNITS-1:0] dup_valid,
    output wire [  NUM_UNITS*NUM_UNITS-1:0] dup_select,
    output wire [          NUM_UNITS*3-1:0] dup_primary
);

  localparam NU = NUM_UNITS;
  localparam CW = `PG_CLASS_W;
  localparam EPOCH_W = (DUP_EPOCH > 1) ? $clog2(DUP_EPOCH) : 1;
  localparam integer EPOCH_LAST = DUP_EPOCH - 1;
  localparam integer ROTATION_LAST = NU - 1;

  // bit u*NU+s is set when slot s lies at or after the start of unit u
  function [NU*NU-1:0] start_masks;
    input [2:0] rotation;
    integer mask_unit;
    integer mask_slot;
    integer start;
    begin
      for (mask_unit = 0; mask_unit < NU; mask_unit = mask_unit + 1) begin
        start = {29'd0, rotation} + mask_unit;
        if (start >= NU) begin
          start = start - NU;
        end
        for (mask_slot = 0; mask_slot < NU; mask_slot = mask_slot + 1) begin
          start_masks[mask_unit*NU+mask_slot] = (mask_slot >= start);
        end
      end
    end
  endfunction

  // epoch counter and rotation, free running from reset release
  reg [EPOCH_W-1:0] epoch_count_reg;
  reg [2:0] rotation_reg;
  reg [NU*NU-1:0] start_mask_reg;

  wire epoch_end = (epoch_count_reg == EPOCH_LAST[EPOCH_W-1:0]);
  wire [2:0] rotation_next = (rotation_reg == ROTATION_LAST[2:0]) ? 3'd0 : rotation_reg + 3'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_count_reg <= {EPOCH_W{1'b0}};
      rotation_reg    <= 3'd0;
      start_mask_reg  <= start_masks(3'd0);
    end else if (epoch_end) begin
      epoch_count_reg <= {EPOCH_W{1'b0}};
      rotation_reg    <= rotation_next;
      start_mask_reg  <= start_masks(rotation_next);
    end else begin
      epoch_count_reg <= epoch_count_reg + 1'b1;
    end
  end

  // duplicable slots
  reg     [NU-1:0] duplicable;
  integer          class_slot;

  always @* begin
    for (class_slot = 0; class_slot < NU; class_slot = class_slot + 1) begin
      duplicable[class_slot] = (slot_class[class_slot*CW+:CW] == `PG_CLASS_ALU) ||
                               (slot_class[class_slot*CW+:CW] == `PG_CLASS_SHIFT) ||
                               (slot_class[class_slot*CW+:CW] == `PG_CLASS_MAC);
    end
  end

  genvar unit;
  genvar slot;
  generate
    for (unit = 0; unit < NU; unit = unit + 1) begin : g_unit
      wire [NU-1:0] candidate;
      wire [NU-1:0] confirm;

      for (slot = 0; slot < NU; slot = slot + 1) begin : g_slot
        assign candidate[slot] = duplicable[slot] && static_capable[slot*NU+unit];
        assign confirm[slot]   = unit_select[slot*NU+slot] && unit_capable[slot*NU+unit];
      end

      // first candidate at or after the start, else the first one from slot 0
      wire    [NU-1:0] upper = candidate & start_mask_reg[unit*NU+:NU];
      wire    [NU-1:0] upper_first = upper & ~(upper - 1'b1);
      wire    [NU-1:0] wrapped_first = candidate & ~(candidate - 1'b1);
      wire    [NU-1:0] pick = (|upper) ? upper_first : wrapped_first;

      reg     [   2:0] pick_slot;
      integer          position;

      always @* begin
        pick_slot = 3'd0;
        for (position = 0; position < NU; position = position + 1) begin
          if (pick[position]) begin
            pick_slot = pick_slot | position[2:0];
          end
        end
      end

      // confirm with the router decision of this cycle
      wire lane_free = enable && first && slot_idle[unit] && !(|unit_select[unit*NU+:NU]);

      assign dup_select[unit*NU+:NU] = {NU{lane_free}} & pick & confirm;
      assign dup_valid[unit]         = |dup_select[unit*NU+:NU];
      assign dup_primary[unit*3+:3]  = dup_valid[unit] ? pick_slot : 3'd0;
    end
  endgenerate

endmodule
