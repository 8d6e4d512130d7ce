`include "pg_defs.vh"

module pg_repair_port_checker #(
    parameter int NUM_CLIENTS = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_CLIENTS-1:0] s_req_valid,
    input logic [NUM_CLIENTS-1:0] s_req_ready,
    input logic [NUM_CLIENTS-1:0] s_rsp_valid,
    input logic [NUM_CLIENTS-1:0] s_rsp_ready,
    input logic [NUM_CLIENTS-1:0] s_req_host,
    input logic                   m_req_valid,
    input logic                   m_req_ready,
    input logic                   m_req_write,
    input logic                   m_req_last,
    input logic                   m_req_host,
    input logic                   m_rsp_valid,
    input logic                   m_rsp_ready,
    input logic                   m_rsp_last,
    input logic [NUM_CLIENTS-1:0] grant_reg,
    input logic                   axi_wait,
    input logic                   progress
);

  // shadow count of bursts owed a response, and an open write burst
  int owed;
  logic burst_open;
  logic req_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed <= 0;
      burst_open <= 1'b0;
      req_held <= 1'b0;
    end else begin
      owed <= owed + int'(m_req_valid && m_req_ready && (!m_req_write || m_req_last)) -
          int'(m_rsp_valid && m_rsp_ready && m_rsp_last);
      if (m_req_valid && m_req_ready && m_req_write) burst_open <= !m_req_last;
      req_held <= m_req_valid && !m_req_ready;
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(grant_reg))
  else $error("a_grant_onehot");

  // the grant moves only with nothing owed, no burst open and no request held
  a_grant_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(grant_reg) |->
      $past(owed == 0 && !burst_open && !req_held))
  else $error("a_grant_quiet");

  // only the granted client sees ready and responses
  a_ready_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (s_req_ready & ~grant_reg) == '0)
  else $error("a_ready_granted");
  a_rsp_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (s_rsp_valid & ~grant_reg) == '0)
  else $error("a_rsp_granted");

  // a request offered to the crossbar stays until it is taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_held |-> m_req_valid)
  else $error("a_req_hold");

  // a request that waits anywhere but under AXI backpressure is no progress
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      progress == $past((m_req_valid && m_req_ready) || (m_rsp_valid && m_rsp_ready) || axi_wait))
  else $error("a_progress");

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    // a request carries the host's rights exactly when the client that issued it has them
    a_host_rights :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_req_valid && s_req_valid[client] && s_req_ready[client] |-> m_req_host == s_req_host[client])
    else $error("a_host_rights client %0d", client);
    c_granted :
    cover property (@(posedge clk) disable iff (!rst_n) grant_reg[client] && s_req_valid[client] && s_req_ready[client]);
  end

endmodule

bind pg_repair_port pg_repair_port_checker #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_pg_repair_port_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_ready(s_rsp_ready),
    .s_req_host (s_req_host),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_write(m_req_write),
    .m_req_last (m_req_last),
    .m_req_host (m_req_host),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_last (m_rsp_last),
    .grant_reg  (grant_reg),
    .axi_wait   (axi_wait),
    .progress   (progress)
);
