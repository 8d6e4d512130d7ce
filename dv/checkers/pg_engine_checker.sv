`include "pg_defs.vh"

module pg_engine_checker #(
    parameter int IN_DEPTH = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     kat_start,
    input logic                     busy,
    input logic                     done,
    input logic                     error,
    input logic                     progress,
    input logic                     kat_done,
    input logic                     step_enable,
    input logic                     m_req_valid,
    input logic                     m_req_ready,
    input logic [   `PG_BUS_AW-1:0] m_req_addr,
    input logic                     m_req_write,
    input logic [`PG_BUS_LEN_W-1:0] m_req_len,
    input logic                     m_req_last,
    input logic [   `PG_BUS_DW-1:0] m_req_wdata,
    input logic [   `PG_BUS_SW-1:0] m_req_wstrb,
    input logic                     m_rsp_valid,
    input logic                     m_rsp_ready,
    input logic [              2:0] credit,
    input logic                     in_push,
    input logic                     in_ready,
    input logic                     out_push,
    input logic                     out_ready,
    input logic                     tag_push,
    input logic                     tag_ready,
    input logic                     search_busy
);

  // request channel holds its beat until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      {m_req_addr, m_req_write, m_req_len, m_req_last, m_req_wdata, m_req_wstrb}
  ));

  assert property (@(posedge clk) !rst_n |=> !m_req_valid);

  // responses are never refused
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_ready);

  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_write |-> m_req_last);

  // the second beat of a bundle write follows its first at the next 16 bytes
  logic burst_open;
  logic [`PG_BUS_AW-1:0] burst_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
      burst_next <= '0;
    end else if (m_req_valid && m_req_ready) begin
      burst_open <= m_req_write && !m_req_last;
      burst_next <= m_req_addr + 16;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    burst_open && m_req_valid |-> m_req_write && m_req_last && (m_req_addr == burst_next));

  // a mark write sets exactly one word
  assert property (@(posedge clk) disable iff (!rst_n)
    m_req_valid && m_req_write && (m_req_addr[19:16] == 4'h8) |->
      $onehot({m_req_wstrb[12], m_req_wstrb[8], m_req_wstrb[4], m_req_wstrb[0]}) &&
      m_req_len == '0 && m_req_last);

  // no buffer is pushed while full, and read credits cover the input buffer
  assert property (@(posedge clk) disable iff (!rst_n) in_push |-> in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_ready);
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit) <= IN_DEPTH);

  // a stalled engine starts no request
  assert property (@(posedge clk) disable iff (!rst_n)
    !step_enable && !m_req_valid |=> !m_req_valid);

  // run handshake
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  assert property (@(posedge clk) disable iff (!rst_n) kat_done |=> !kat_done);
  assert property (@(posedge clk) disable iff (!rst_n) busy && error |=> error);
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !search_busy && !progress);
  assert property (@(posedge clk) disable iff (!rst_n) !busy && start |=> busy);
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start && kat_start |=> busy);

  cover property (@(posedge clk) disable iff (!rst_n) done && !error);
  cover property (@(posedge clk) disable iff (!rst_n) done && error);
  cover property (@(posedge clk) disable iff (!rst_n) int'(credit) == IN_DEPTH);

endmodule

bind pg_engine pg_engine_checker #(
    .IN_DEPTH(IN_DEPTH)
) u_pg_engine_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .kat_start  (kat_start),
    .busy       (busy),
    .done       (done),
    .error      (error),
    .progress   (progress),
    .kat_done   (kat_done),
    .step_enable(step_enable),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_addr (m_req_addr),
    .m_req_write(m_req_write),
    .m_req_len  (m_req_len),
    .m_req_last (m_req_last),
    .m_req_wdata(m_req_wdata),
    .m_req_wstrb(m_req_wstrb),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .credit     (credit_reg),
    .in_push    (in_push),
    .in_ready   (in_ready),
    .out_push   (out_push),
    .out_ready  (out_ready),
    .tag_push   (tag_push),
    .tag_ready  (tag_ready),
    .search_busy(search_busy)
);
