`include "pg_defs.vh"

module pg_exec #(
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input  wire clk,
    input  wire rst_n,
    input  wire hold,
    input  wire [NUM_UNITS-1:0] issue_valid,
    input  wire [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input  wire [NUM_UNITS*32-1:0] issue_imm,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    input  wire [NUM_UNITS-1:0] issue_use_a,
    input  wire [NUM_UNITS-1:0] issue_use_b,
    input  wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    input  wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    output wire [`PG_NUM_PREDS-1:0] pred_state,
    input  wire [`PG_REG_IDX_W-1:0] ctrl_read_addr,
    output wire [31:0] ctrl_read_data,
    output wire [1:0] mem_valid,
    output wire [2*3-1:0] mem_op,
    output wire [2*32-1:0] mem_base,
    output wire [2*32-1:0] mem_offset,
    output wire [2*32-1:0] mem_store_data,
    output wire [2*`PG_REG_IDX_W-1:0] mem_rd,
    input  wire [1:0] load_valid,
    input  wire [2*`PG_REG_IDX_W-1:0] load_rd,
    input  wire [2*32-1:0] load_data,
    output wire [NUM_UNITS-1:0] rf_write_enable,
    output wire [NUM_UNITS*`PG_REG_IDX_W-1:0] rf_write_addr,
    output wire [NUM_UNITS*32-1:0] rf_write_data,
    output wire [NUM_UNITS-1:0] rf_write_load,
    output wire [NUM_UNITS-1:0] pred_write_enable,
    output wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] pred_write_index,
    output wire [NUM_UNITS-1:0] pred_write_value,
    output wire [NUM_UNITS-1:0] acc_write_enable,
    output wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] acc_write_index,
    output wire [NUM_UNITS*`PG_ACC_W-1:0] acc_write_value
);

endmodule
