`include "pg_defs.vh"

// arbitration of one crossbar target: an initiator that is a candidate at every burst start
// is granted before NUM_INIT - 1 bursts of other initiators have started
module pg_xbar_grant_formal #(
    parameter int NUM_CORES = 1
) (
    input logic clk,
    input logic [(2*NUM_CORES+2)-1:0] req_valid,
    input logic [(2*NUM_CORES+2)-1:0] req_new_ok,
    input logic [(2*NUM_CORES+2)-1:0] req_cont,
    input logic [(2*NUM_CORES+2)*(`PG_BUS_AW+`PG_BUS_LEN_W+`PG_BUS_DW+`PG_BUS_SW+2)-1:0] req_payload,
    input logic m_req_ready,
    input logic m_rsp_valid,
    input logic [`PG_BUS_DW-1:0] m_rsp_rdata,
    input logic [1:0] m_rsp_err,
    input logic m_rsp_last,
    input logic [(2*NUM_CORES+2)-1:0] init_rsp_ready
);

  localparam int NI = 2 * NUM_CORES + 2;

  logic rst_n;
  logic [NI-1:0] grant;
  logic m_req_valid;
  logic [`PG_BUS_AW-1:0] m_req_addr;
  logic m_req_write;
  logic [`PG_BUS_LEN_W-1:0] m_req_len;
  logic m_req_last;
  logic [`PG_BUS_DW-1:0] m_req_wdata;
  logic [`PG_BUS_SW-1:0] m_req_wstrb;
  logic [`PG_AXI_ID_W-1:0] m_req_id;
  logic m_rsp_ready;
  logic [NI-1:0] rsp_hit;
  logic [`PG_BUS_DW+3-1:0] rsp_payload;

  pg_xbar_target #(
      .NUM_CORES(NUM_CORES),
      .INDEX    (0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_new_ok    (req_new_ok),
      .req_cont      (req_cont),
      .req_payload   (req_payload),
      .grant         (grant),
      .m_req_valid   (m_req_valid),
      .m_req_ready   (m_req_ready),
      .m_req_addr    (m_req_addr),
      .m_req_write   (m_req_write),
      .m_req_len     (m_req_len),
      .m_req_last    (m_req_last),
      .m_req_wdata   (m_req_wdata),
      .m_req_wstrb   (m_req_wstrb),
      .m_req_id      (m_req_id),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_rdata   (m_rsp_rdata),
      .m_rsp_err     (m_rsp_err),
      .m_rsp_last    (m_rsp_last),
      .m_rsp_id      ('0),
      .rsp_hit       (rsp_hit),
      .rsp_payload   (rsp_payload),
      .init_rsp_ready(init_rsp_ready)
  );

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic burst_start;
  logic [NI*4-1:0] passed_reg = '0;

  assign burst_start = !dut.lock_reg && grant != '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= '0;
    end else if (burst_start) begin
      for (int i = 0; i < NI; i++)
      if (grant[i] || !dut.candidate[i]) passed_reg[i*4+:4] <= '0;
      else if (passed_reg[i*4+:4] != 4'hf) passed_reg[i*4+:4] <= passed_reg[i*4+:4] + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (started) begin
      assert ($countones(grant) <= 1);
      assert ((grant & ~dut.candidate) == '0);
      for (int i = 0; i < NI; i++) assert (int'(passed_reg[i*4+:4]) <= NI - 1);
    end
  end

endmodule
