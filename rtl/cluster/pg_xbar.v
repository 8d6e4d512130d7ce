`include "pg_defs.vh"

module pg_xbar #(
    parameter NUM_CORES = 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire [8*3-1:0] remap_core,
    input  wire [3:0] remap_tasks,
    input  wire [(2*NUM_CORES+2)-1:0] s_req_valid,
    output wire [(2*NUM_CORES+2)-1:0] s_req_ready,
    input  wire [(2*NUM_CORES+2)*`PG_BUS_AW-1:0] s_req_addr,
    input  wire [(2*NUM_CORES+2)-1:0] s_req_write,
    input  wire [(2*NUM_CORES+2)*`PG_BUS_LEN_W-1:0] s_req_len,
    input  wire [(2*NUM_CORES+2)-1:0] s_req_last,
    input  wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_req_wdata,
    input  wire [(2*NUM_CORES+2)*`PG_BUS_SW-1:0] s_req_wstrb,
    output wire [(2*NUM_CORES+2)-1:0] s_rsp_valid,
    input  wire [(2*NUM_CORES+2)-1:0] s_rsp_ready,
    output wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_rsp_rdata,
    output wire [(2*NUM_CORES+2)*2-1:0] s_rsp_err,
    output wire [(2*NUM_CORES+2)-1:0] s_rsp_last,
    output wire [(2*NUM_CORES+2)-1:0] m_req_valid,
    input  wire [(2*NUM_CORES+2)-1:0] m_req_ready,
    output wire [(2*NUM_CORES+2)*`PG_BUS_AW-1:0] m_req_addr,
    output wire [(2*NUM_CORES+2)-1:0] m_req_write,
    output wire [(2*NUM_CORES+2)*`PG_BUS_LEN_W-1:0] m_req_len,
    output wire [(2*NUM_CORES+2)-1:0] m_req_last,
    output wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] m_req_wdata,
    output wire [(2*NUM_CORES+2)*`PG_BUS_SW-1:0] m_req_wstrb,
    input  wire [(2*NUM_CORES+2)-1:0] m_rsp_valid,
    output wire [(2*NUM_CORES+2)-1:0] m_rsp_ready,
    input  wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] m_rsp_rdata,
    input  wire [(2*NUM_CORES+2)*2-1:0] m_rsp_err,
    input  wire [(2*NUM_CORES+2)-1:0] m_rsp_last,
    output wire [(2*NUM_CORES+2)*`PG_AXI_ID_W-1:0] m_req_id,
    input  wire [`PG_AXI_ID_W-1:0] m_axi_rsp_id
);

endmodule
