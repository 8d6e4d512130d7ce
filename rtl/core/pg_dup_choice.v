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

  // placeholder until the choice is written
  assign dup_valid = {NUM_UNITS{1'b0}};
  assign dup_select = {NUM_UNITS * NUM_UNITS{1'b0}};
  assign dup_primary = {NUM_UNITS * 3{1'b0}};

endmodule
