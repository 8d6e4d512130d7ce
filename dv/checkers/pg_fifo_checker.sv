module pg_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // shadow contents, from the ports alone
  logic [WIDTH-1:0] shadow_q[$];
  int shadow_count;
  logic [WIDTH-1:0] shadow_head;
  logic [WIDTH-1:0] head_before;
  logic held;
  logic reset_before;

  initial reset_before = 1'b0;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    reset_before <= !rst_n;
    head_before  <= m_data;
    held         <= rst_n && m_valid && !m_ready;
    if (!rst_n) begin
      shadow_q.delete();
    end else begin
      if (m_valid && m_ready && shadow_q.size() != 0) void'(shadow_q.pop_front());
      if (s_valid && s_ready) shadow_q.push_back(s_data);
    end
    shadow_count = shadow_q.size();
    if (shadow_count != 0) shadow_head = shadow_q[0];
  end
  /* verilator lint_on BLKSEQ */

  // s_ready stays low for the first cycle out of reset
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_count <= DEPTH && m_valid == (shadow_count != 0) &&
      (s_ready == (shadow_count < DEPTH) || reset_before && !s_ready))
  else $error("a_count: %0d entries, m_valid %b s_ready %b", shadow_count, m_valid, s_ready);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data == shadow_head)
  else $error("a_order: head %h, expected %h", m_data, shadow_head);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> m_valid && m_data == head_before)
  else $error("a_hold");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_before |-> !s_ready && !m_valid)
  else $error("a_quiet_in_reset");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_count == DEPTH);

endmodule

bind pg_fifo pg_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pg_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
