`include "pg_defs.vh"

module pg_xbar #(
    parameter NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [8*3-1:0] remap_core,
    input wire [3:0] remap_tasks,
    input wire boot_running,
    input wire [NUM_CORES-1:0] core_halted,
    input wire [NUM_CORES-1:0] rights_local,
    input wire [NUM_CORES-1:0] rights_own_ptcm,
    input wire [NUM_CORES-1:0] rights_master,
    input wire [NUM_CORES-1:0] rights_host,
    output wire [(2*NUM_CORES+2)-1:0] fw_refused,
    output reg [`PG_BUS_AW-1:0] fw_address,
    output reg [`PG_AXI_ID_W-1:0] fw_initiator,
    input wire [(2*NUM_CORES+2)-1:0] s_req_valid,
    output wire [(2*NUM_CORES+2)-1:0] s_req_ready,
    input wire [(2*NUM_CORES+2)*`PG_BUS_AW-1:0] s_req_addr,
    input wire [(2*NUM_CORES+2)-1:0] s_req_write,
    input wire [(2*NUM_CORES+2)*`PG_BUS_LEN_W-1:0] s_req_len,
    input wire [(2*NUM_CORES+2)-1:0] s_req_last,
    input wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_req_wdata,
    input wire [(2*NUM_CORES+2)*`PG_BUS_SW-1:0] s_req_wstrb,
    output wire [(2*NUM_CORES+2)-1:0] s_rsp_valid,
    input wire [(2*NUM_CORES+2)-1:0] s_rsp_ready,
    output wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_rsp_rdata,
    output wire [(2*NUM_CORES+2)*2-1:0] s_rsp_err,
    output wire [(2*NUM_CORES+2)-1:0] s_rsp_last,
    output wire [(2*NUM_CORES+2)-1:0] m_req_valid,
    input wire [(2*NUM_CORES+2)-1:0] m_req_ready,
    output wire [(2*NUM_CORES+2)*`PG_BUS_AW-1:0] m_req_addr,
    output wire [(2*NUM_CORES+2)-1:0] m_req_write,
    output wire [(2*NUM_CORES+2)*`PG_BUS_LEN_W-1:0] m_req_len,
    output wire [(2*NUM_CORES+2)-1:0] m_req_last,
    output wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] m_req_wdata,
    output wire [(2*NUM_CORES+2)*`PG_BUS_SW-1:0] m_req_wstrb,
    input wire [(2*NUM_CORES+2)-1:0] m_rsp_valid,
    output wire [(2*NUM_CORES+2)-1:0] m_rsp_ready,
    input wire [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] m_rsp_rdata,
    input wire [(2*NUM_CORES+2)*2-1:0] m_rsp_err,
    input wire [(2*NUM_CORES+2)-1:0] m_rsp_last,
    output wire [(2*NUM_CORES+2)*`PG_AXI_ID_W-1:0] m_req_id,
    input wire [`PG_AXI_ID_W-1:0] m_axi_rsp_id
);

  localparam NUM_INIT = 2 * NUM_CORES + 2;
  localparam NUM_TGT = 2 * NUM_CORES + 2;
  localparam REQ_W = `PG_BUS_AW + `PG_BUS_LEN_W + `PG_BUS_DW + `PG_BUS_SW + 2;
  localparam RSP_W = `PG_BUS_DW + 3;
  localparam ROUTE_DEPTH = 8;

  // request heads, one row per initiator
  wire [NUM_INIT*NUM_TGT-1:0] head_target_valid;
  wire [NUM_INIT-1:0] head_new_ok;
  wire [NUM_INIT-1:0] head_cont;
  wire [NUM_INIT*REQ_W-1:0] head_payload;
  wire [NUM_INIT-1:0] init_rsp_ready;
  wire [NUM_INIT*`PG_BUS_AW-1:0] refused_addr;

  // one row per target
  wire [NUM_TGT*NUM_INIT-1:0] target_req_valid;
  wire [NUM_TGT*NUM_INIT-1:0] target_grant;
  wire [NUM_TGT*NUM_INIT-1:0] target_rsp_hit;
  wire [NUM_TGT*RSP_W-1:0] target_rsp_payload;

  // the same, one row per initiator
  wire [NUM_INIT*NUM_TGT-1:0] init_grant;
  wire [NUM_INIT*NUM_TGT-1:0] init_rsp_hit;

  genvar init_idx;
  genvar tgt_idx;

  generate
    for (init_idx = 0; init_idx < NUM_INIT; init_idx = init_idx + 1) begin : g_transpose
      for (tgt_idx = 0; tgt_idx < NUM_TGT; tgt_idx = tgt_idx + 1) begin : g_cell
        assign target_req_valid[tgt_idx*NUM_INIT+init_idx] = head_target_valid[init_idx*NUM_TGT+tgt_idx];
        assign init_grant[init_idx*NUM_TGT+tgt_idx] = target_grant[tgt_idx*NUM_INIT+init_idx];
        assign init_rsp_hit[init_idx*NUM_TGT+tgt_idx] = target_rsp_hit[tgt_idx*NUM_INIT+init_idx];
      end
    end
  endgenerate

  // initiator ports
  generate
    for (init_idx = 0; init_idx < NUM_INIT; init_idx = init_idx + 1) begin : g_init
      pg_xbar_initiator #(
          .NUM_CORES(NUM_CORES),
          .INDEX    (init_idx)
      ) u_initiator (
          .clk              (clk),
          .rst_n            (rst_n),
          .remap_core       (remap_core),
          .remap_tasks      (remap_tasks),
          .boot_running     (boot_running),
          .core_halted      (core_halted),
          .rights_local     (rights_local),
          .rights_own_ptcm  (rights_own_ptcm),
          .rights_master    (rights_master),
          .rights_host      (rights_host),
          .refused          (fw_refused[init_idx]),
          .refused_addr     (refused_addr[init_idx*`PG_BUS_AW+:`PG_BUS_AW]),
          .s_req_valid      (s_req_valid[init_idx]),
          .s_req_ready      (s_req_ready[init_idx]),
          .s_req_addr       (s_req_addr[init_idx*`PG_BUS_AW+:`PG_BUS_AW]),
          .s_req_write      (s_req_write[init_idx]),
          .s_req_len        (s_req_len[init_idx*`PG_BUS_LEN_W+:`PG_BUS_LEN_W]),
          .s_req_last       (s_req_last[init_idx]),
          .s_req_wdata      (s_req_wdata[init_idx*`PG_BUS_DW+:`PG_BUS_DW]),
          .s_req_wstrb      (s_req_wstrb[init_idx*`PG_BUS_SW+:`PG_BUS_SW]),
          .s_rsp_valid      (s_rsp_valid[init_idx]),
          .s_rsp_ready      (s_rsp_ready[init_idx]),
          .s_rsp_rdata      (s_rsp_rdata[init_idx*`PG_BUS_DW+:`PG_BUS_DW]),
          .s_rsp_err        (s_rsp_err[init_idx*2+:2]),
          .s_rsp_last       (s_rsp_last[init_idx]),
          .head_target_valid(head_target_valid[init_idx*NUM_TGT+:NUM_TGT]),
          .head_new_ok      (head_new_ok[init_idx]),
          .head_cont        (head_cont[init_idx]),
          .head_payload     (head_payload[init_idx*REQ_W+:REQ_W]),
          .grant            (init_grant[init_idx*NUM_TGT+:NUM_TGT]),
          .rsp_hit          (init_rsp_hit[init_idx*NUM_TGT+:NUM_TGT]),
          .rsp_payload      (target_rsp_payload),
          .rsp_ready        (init_rsp_ready[init_idx])
      );
    end
  endgenerate

  // refusal log: the lowest-numbered initiator refused in a cycle
  localparam ID_W = `PG_AXI_ID_W;
  localparam [ID_W-1:0] REPAIR_ID_BASE = `PG_ID_REPAIR_BASE;
  localparam [ID_W-1:0] HOST_ID = `PG_ID_HOST;
  localparam [ID_W-1:0] DEBUG_ID = `PG_ID_DEBUG;
  integer initiator;

  always @(*) begin
    fw_address   = {`PG_BUS_AW{1'b0}};
    fw_initiator = {ID_W{1'b0}};
    for (initiator = NUM_INIT - 1; initiator >= 0; initiator = initiator - 1) begin
      if (fw_refused[initiator]) begin
        fw_address = refused_addr[initiator*`PG_BUS_AW+:`PG_BUS_AW];
        if (initiator < NUM_CORES) begin
          fw_initiator = initiator[ID_W-1:0];
        end else if (initiator < 2 * NUM_CORES) begin
          fw_initiator = REPAIR_ID_BASE + initiator[ID_W-1:0] - NUM_CORES[ID_W-1:0];
        end else if (initiator == 2 * NUM_CORES) begin
          fw_initiator = HOST_ID;
        end else begin
          fw_initiator = DEBUG_ID;
        end
      end
    end
  end

  // target ports
  generate
    for (tgt_idx = 0; tgt_idx < NUM_TGT; tgt_idx = tgt_idx + 1) begin : g_target
      pg_xbar_target #(
          .NUM_CORES  (NUM_CORES),
          .INDEX      (tgt_idx),
          .ROUTE_DEPTH(ROUTE_DEPTH)
      ) u_target (
          .clk           (clk),
          .rst_n         (rst_n),
          .req_valid     (target_req_valid[tgt_idx*NUM_INIT+:NUM_INIT]),
          .req_new_ok    (head_new_ok),
          .req_cont      (head_cont),
          .req_payload   (head_payload),
          .grant         (target_grant[tgt_idx*NUM_INIT+:NUM_INIT]),
          .m_req_valid   (m_req_valid[tgt_idx]),
          .m_req_ready   (m_req_ready[tgt_idx]),
          .m_req_addr    (m_req_addr[tgt_idx*`PG_BUS_AW+:`PG_BUS_AW]),
          .m_req_write   (m_req_write[tgt_idx]),
          .m_req_len     (m_req_len[tgt_idx*`PG_BUS_LEN_W+:`PG_BUS_LEN_W]),
          .m_req_last    (m_req_last[tgt_idx]),
          .m_req_wdata   (m_req_wdata[tgt_idx*`PG_BUS_DW+:`PG_BUS_DW]),
          .m_req_wstrb   (m_req_wstrb[tgt_idx*`PG_BUS_SW+:`PG_BUS_SW]),
          .m_req_id      (m_req_id[tgt_idx*`PG_AXI_ID_W+:`PG_AXI_ID_W]),
          .m_rsp_valid   (m_rsp_valid[tgt_idx]),
          .m_rsp_ready   (m_rsp_ready[tgt_idx]),
          .m_rsp_rdata   (m_rsp_rdata[tgt_idx*`PG_BUS_DW+:`PG_BUS_DW]),
          .m_rsp_err     (m_rsp_err[tgt_idx*2+:2]),
          .m_rsp_last    (m_rsp_last[tgt_idx]),
          .m_rsp_id      (m_axi_rsp_id),
          .rsp_hit       (target_rsp_hit[tgt_idx*NUM_INIT+:NUM_INIT]),
          .rsp_payload   (target_rsp_payload[tgt_idx*RSP_W+:RSP_W]),
          .init_rsp_ready(init_rsp_ready)
      );
    end
  endgenerate

endmodule
