`include "pg_defs.vh"

module pg_axi_mgr_checker #(
    parameter int NUM_CORES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_req_valid,
    input logic                     s_req_ready,
    input logic [   `PG_BUS_AW-1:0] s_req_addr,
    input logic                     s_req_write,
    input logic [`PG_BUS_LEN_W-1:0] s_req_len,
    input logic                     s_req_last,
    input logic [   `PG_BUS_DW-1:0] s_req_wdata,
    input logic [   `PG_BUS_SW-1:0] s_req_wstrb,
    input logic [ `PG_AXI_ID_W-1:0] s_req_id,
    input logic                     s_rsp_valid,
    input logic                     s_rsp_ready,
    input logic [   `PG_BUS_DW-1:0] s_rsp_rdata,
    input logic [              1:0] s_rsp_err,
    input logic                     s_rsp_last,
    input logic [ `PG_AXI_ID_W-1:0] s_rsp_id,
    input logic [ `PG_AXI_ID_W-1:0] m_axi_awid,
    input logic [             31:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic [              2:0] m_axi_awsize,
    input logic [              1:0] m_axi_awburst,
    input logic                     m_axi_awlock,
    input logic [              3:0] m_axi_awcache,
    input logic [              2:0] m_axi_awprot,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [   `PG_AXI_DW-1:0] m_axi_wdata,
    input logic [   `PG_AXI_SW-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [ `PG_AXI_ID_W-1:0] m_axi_bid,
    input logic [              1:0] m_axi_bresp,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [ `PG_AXI_ID_W-1:0] m_axi_arid,
    input logic [             31:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic                     m_axi_arlock,
    input logic [              3:0] m_axi_arcache,
    input logic [              2:0] m_axi_arprot,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [ `PG_AXI_ID_W-1:0] m_axi_rid,
    input logic [              1:0] m_axi_rresp,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [    NUM_CORES-1:0] repair_wait
);

  localparam int MaxOutstanding = 4;
  localparam int NumIds = 1 << `PG_AXI_ID_W;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // Shadow counts, written with blocking assignments. AW and W are matched
  // by order, because AXI4 write data carries no ID and may run ahead of
  // its address.
  int reads_open;
  int writes_open;
  int reads_by_id[NumIds];
  int writes_by_id[NumIds];
  int aw_len_q[$];
  int w_burst_q[$];
  int w_beats;
  logic w_len_checked;
  logic w_len_match;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  = 0;
      writes_open = 0;
      for (int id = 0; id < NumIds; id++) begin
        reads_by_id[id]  = 0;
        writes_by_id[id] = 0;
      end
      aw_len_q.delete();
      w_burst_q.delete();
      w_beats = 0;
      w_len_checked = 1'b0;
      w_len_match = 1'b1;
    end else begin
      if (ar_fire) begin
        reads_open = reads_open + 1;
        reads_by_id[m_axi_arid] = reads_by_id[m_axi_arid] + 1;
      end
      if (r_fire && m_axi_rlast) begin
        reads_open = reads_open - 1;
        reads_by_id[m_axi_rid] = reads_by_id[m_axi_rid] - 1;
      end
      if (aw_fire) begin
        writes_open = writes_open + 1;
        writes_by_id[m_axi_awid] = writes_by_id[m_axi_awid] + 1;
        aw_len_q.push_back(int'(m_axi_awlen));
      end
      if (b_fire) begin
        writes_open = writes_open - 1;
        writes_by_id[m_axi_bid] = writes_by_id[m_axi_bid] - 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_burst_q.push_back(w_beats);
          w_beats = 0;
        end else begin
          w_beats = w_beats + 1;
        end
      end
      w_len_checked = 1'b0;
      w_len_match   = 1'b1;
      if (aw_len_q.size() != 0 && w_burst_q.size() != 0) begin
        w_len_checked = 1'b1;
        w_len_match   = (aw_len_q.pop_front() == w_burst_q.pop_front());
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Nothing is issued or accepted in reset, from the second reset edge.
  // reset_before starts clear, so a random start state cannot fake a reset
  // cycle.
  logic reset_before;

  initial reset_before = 1'b0;

  always @(posedge clk) reset_before <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_before |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready &&
      !s_req_ready && !s_rsp_valid)
  else $error("a_quiet_in_reset");

  // valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("a_aw_hold");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("a_w_hold");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("a_ar_hold");
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_valid && !s_rsp_ready |=> s_rsp_valid && $stable(
      {s_rsp_rdata, s_rsp_err, s_rsp_last, s_rsp_id}
  ))
  else $error("a_rsp_hold");

  // fixed attributes and burst shape
  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
      m_axi_awcache == 4'd0 && m_axi_awprot == 3'd0 && m_axi_awlen < 16 &&
      ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) < 9'd256)
  else $error("a_aw_attributes");
  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && !m_axi_arlock &&
      m_axi_arcache == 4'd0 && m_axi_arprot == 3'd0 && m_axi_arlen < 16 &&
      ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) < 9'd256)
  else $error("a_ar_attributes");

  // wlast on the last beat of its burst
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_len_checked |-> w_len_match)
  else $error("a_wlast");

  // outstanding limits
  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MaxOutstanding)
  else $error("a_reads_open");
  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MaxOutstanding)
  else $error("a_writes_open");

  // the subordinate answers only what was asked
  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> reads_by_id[m_axi_rid] > 0)
  else $error("a_r_owed");
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> writes_by_id[m_axi_bid] > 0)
  else $error("a_b_owed");

  // the manager never asks for exclusive access, so EXOKAY is a fault
  a_no_exokay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_rvalid |-> m_axi_rresp != 2'b01) and (m_axi_bvalid |-> m_axi_bresp != 2'b01))
  else $error("a_no_exokay");

  // bus side requests from the crossbar
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_valid && !s_req_ready |=> s_req_valid &&
      $stable(
      {s_req_addr, s_req_write, s_req_len, s_req_last, s_req_wdata, s_req_wstrb, s_req_id}
  ))
  else $error("a_req_hold");

  // owner of the write data beat on the bus, by the order of the AW handshakes
  logic [`PG_AXI_ID_W-1:0] aw_id_q[$];
  int w_ahead;
  logic [`PG_AXI_ID_W-1:0] w_owner;

  always_comb w_owner = (aw_id_q.size() != 0) ? aw_id_q[0] : m_axi_awid;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_id_q.delete();
      w_ahead <= 0;
    end else begin
      if (aw_fire && w_ahead == 0) aw_id_q.push_back(m_axi_awid);
      if (w_fire && m_axi_wlast && aw_id_q.size() != 0) void'(aw_id_q.pop_front());
      w_ahead <= w_ahead + int'(w_fire && m_axi_wlast && aw_id_q.size() == 0 && !aw_fire) -
          int'(aw_fire && w_ahead != 0);
    end
  end

  // a repair port is reported waiting exactly when one of its requests sat
  // on an AXI channel with ready low in the cycle before
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_repair_wait
    localparam logic [`PG_AXI_ID_W-1:0] Id = `PG_AXI_REPAIR_ID + core;
    a_repair_wait :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
        repair_wait[core] == $past(
        (m_axi_arvalid && !m_axi_arready && m_axi_arid == Id) ||
            (m_axi_awvalid && !m_axi_awready && m_axi_awid == Id) ||
            (m_axi_wvalid && !m_axi_wready && w_owner == Id)
    ))
    else $error("a_repair_wait core %0d", core);
  end

  c_four_reads :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open == MaxOutstanding);
  c_four_writes :
  cover property (@(posedge clk) disable iff (!rst_n) writes_open == MaxOutstanding);

endmodule

bind pg_axi_mgr pg_axi_mgr_checker #(
    .NUM_CORES(NUM_CORES)
) u_pg_axi_mgr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_ready  (s_req_ready),
    .s_req_addr   (s_req_addr),
    .s_req_write  (s_req_write),
    .s_req_len    (s_req_len),
    .s_req_last   (s_req_last),
    .s_req_wdata  (s_req_wdata),
    .s_req_wstrb  (s_req_wstrb),
    .s_req_id     (s_req_id),
    .s_rsp_valid  (s_rsp_valid),
    .s_rsp_ready  (s_rsp_ready),
    .s_rsp_rdata  (s_rsp_rdata),
    .s_rsp_err    (s_rsp_err),
    .s_rsp_last   (s_rsp_last),
    .s_rsp_id     (s_rsp_id),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .repair_wait  (repair_wait)
);
