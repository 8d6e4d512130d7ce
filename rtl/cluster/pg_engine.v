`include "pg_defs.vh"

module pg_engine #(
    parameter CORE_ID = 0,
    parameter NUM_CORES = 4,
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_CORES*NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_CORES * NUM_UNITS{3'b111}}
) (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [ 2:0] target,
    input  wire [10:0] length,
    output wire        busy,
    output wire        done,
    output wire        error,
    output wire        progress,
    output wire [31:0] marked,
    output wire [31:0] cycles,
    input  wire        kat_start,
    output wire        kat_done,
    output wire        kat_pass,

    output wire                     m_req_valid,
    input  wire                     m_req_ready,
    output wire [   `PG_BUS_AW-1:0] m_req_addr,
    output wire                     m_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_req_len,
    output wire                     m_req_last,
    output wire [   `PG_BUS_DW-1:0] m_req_wdata,
    output wire [   `PG_BUS_SW-1:0] m_req_wstrb,
    input  wire                     m_rsp_valid,
    output wire                     m_rsp_ready,
    input  wire [   `PG_BUS_DW-1:0] m_rsp_rdata,
    input  wire [              1:0] m_rsp_err,
    input  wire                     m_rsp_last
);

endmodule
