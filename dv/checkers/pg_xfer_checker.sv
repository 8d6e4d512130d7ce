`include "pg_defs.vh"

module pg_xfer_checker #(
    parameter int FIFO_DEPTH = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_req_valid,
    input logic                        m_req_ready,
    input logic [      `PG_BUS_AW-1:0] m_req_addr,
    input logic                        m_req_write,
    input logic [   `PG_BUS_LEN_W-1:0] m_req_len,
    input logic                        m_req_last,
    input logic [      `PG_BUS_DW-1:0] m_req_wdata,
    input logic [      `PG_BUS_SW-1:0] m_req_wstrb,
    input logic                        m_rsp_valid,
    input logic                        m_rsp_ready,
    input logic                        m_rsp_last,
    input logic                        direct_ready,
    input logic                        abort,
    input logic                        status_busy,
    input logic                        status_done,
    input logic                        status_error,
    input logic                        status_aborted,
    input logic [                 1:0] status_code,
    input logic                        event_done,
    input logic                        event_error,
    input logic                        event_aborted,
    input logic                        burst_active,
    input logic [$clog2(FIFO_DEPTH):0] reserved,
    input logic [$clog2(FIFO_DEPTH):0] data_count,
    input logic                        data_push,
    input logic                        data_ready,
    input logic                        data_pop,
    input logic                        data_valid,
    input logic                        track_push,
    input logic                        track_ready,
    input logic                        track_valid
);

  logic request_fire;
  logic burst_open;
  logic [`PG_BUS_LEN_W-1:0] burst_len;
  logic [`PG_BUS_LEN_W:0] burst_beats;
  logic [`PG_BUS_AW-1:4] burst_next;
  logic burst_first;
  logic abort_owed;
  logic held_beat;

  assign request_fire = m_req_valid && m_req_ready;
  assign burst_first  = !burst_open;

  // an abort is owed its answer from the cycle after the request. A beat that was waiting for
  // ready when the abort came must go out unchanged, so it is told apart from later beats.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_owed <= 1'b0;
      held_beat  <= 1'b0;
    end else begin
      if (abort && !abort_owed) begin
        abort_owed <= 1'b1;
        held_beat  <= m_req_valid && !m_req_ready;
      end else begin
        if (event_aborted) abort_owed <= 1'b0;
        if (request_fire) held_beat <= 1'b0;
      end
    end
  end

  // shadow of the write burst in progress, from the port alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open  <= 1'b0;
      burst_len   <= '0;
      burst_beats <= '0;
      burst_next  <= '0;
    end else if (request_fire && m_req_write) begin
      burst_open  <= !m_req_last;
      burst_len   <= m_req_len;
      burst_beats <= burst_first ? 1 : burst_beats + 1'b1;
      burst_next  <= m_req_addr[`PG_BUS_AW-1:4] + 1'b1;
    end
  end

  // request channel handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      m_req_addr
  ) && $stable(
      m_req_write
  ) && $stable(
      m_req_len
  ) && $stable(
      m_req_last
  ) && $stable(
      m_req_wdata
  ) && $stable(
      m_req_wstrb
  ))
  else $error("pg_xfer: request changed while waiting for ready");

  assert property (@(posedge clk) !rst_n |=> !m_req_valid && !m_rsp_ready && !direct_ready)
  else $error("pg_xfer: request or response ready out of reset");

  // bursts: whole beats, inside one 4 KB page, write beats together and in order
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> m_req_addr[3:0] == 4'd0)
  else $error("pg_xfer: request address not on a beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && (!m_req_write || burst_first) |->
      ({1'b0, m_req_addr[11:4]} + {5'd0, m_req_len}) <= 9'd255)
  else $error("pg_xfer: burst crosses a 4 KB boundary");

  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_write |-> m_req_last)
  else $error("pg_xfer: read request without last");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_write |-> (m_req_wstrb == {`PG_BUS_SW{1'b1}}) ||
      (abort_owed && (m_req_wstrb == {`PG_BUS_SW{1'b0}})))
  else $error("pg_xfer: write beat with partial strobes");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && burst_open |-> m_req_write && (m_req_len == burst_len) &&
      (m_req_addr[`PG_BUS_AW-1:4] == burst_next))
  else $error("pg_xfer: write burst interrupted or out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_write |->
      m_req_last == ((burst_first ? 5'd1 : burst_beats + 1'b1) == {1'b0, m_req_len} + 1'b1))
  else $error("pg_xfer: write burst last flag does not match its length");

  // abort: no new request, later burst beats write nothing, an answer once nothing is owed
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_owed && m_req_valid && !held_beat |-> m_req_write && burst_open)
  else $error("pg_xfer: new request after an abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      abort_owed && m_req_valid && m_req_write && !held_beat |-> m_req_wstrb == {`PG_BUS_SW{1'b0}})
  else $error("pg_xfer: write beat with strobes set after an abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      abort_owed && !track_valid && !burst_active |-> ##[0:FIFO_DEPTH+2] event_aborted)
  else $error("pg_xfer: abort not complete within %0d cycles of its last response", FIFO_DEPTH + 2);

  assert property (@(posedge clk) disable iff (!rst_n) event_aborted |-> abort_owed)
  else $error("pg_xfer: abort answered without a request");

  assert property (@(posedge clk) disable iff (!rst_n) event_aborted |-> !track_valid && !m_req_valid)
  else $error("pg_xfer: abort answered with a request or response owed");

  assert property (@(posedge clk) disable iff (!rst_n) abort_owed |-> !event_done && !event_error)
  else $error("pg_xfer: aborted run reported done or error");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      status_aborted
  ) |-> $past(
      abort_owed
  ) && event_aborted)
  else $error("pg_xfer: STATUS.ABORTED set without an abort");

  assert property (@(posedge clk) disable iff (!rst_n) status_aborted |-> !status_busy && !status_done && !status_error)
  else $error("pg_xfer: STATUS.ABORTED with BUSY, DONE or ERROR");

  cover property (@(posedge clk) disable iff (!rst_n) abort && burst_open && !m_req_last);
  cover property (@(posedge clk) disable iff (!rst_n) abort && track_valid && !m_req_ready);
  cover property (@(posedge clk) disable iff (!rst_n) $rose(status_aborted));

  // buffer credits and the outstanding-request queue
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved) <= FIFO_DEPTH)
  else $error("pg_xfer: more beats reserved than buffered");

  assert property (@(posedge clk) disable iff (!rst_n) data_count <= reserved)
  else $error("pg_xfer: buffer holds unreserved beats");

  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_ready)
  else $error("pg_xfer: read data pushed into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data_valid)
  else $error("pg_xfer: write beat taken from an empty buffer");

  assert property (@(posedge clk) disable iff (!rst_n) track_push |-> track_ready)
  else $error("pg_xfer: request issued with the outstanding queue full");

  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid && m_rsp_ready |-> track_valid)
  else $error("pg_xfer: response without an outstanding request");

  // status
  assert property (@(posedge clk) disable iff (!rst_n)
      !(status_busy && (status_done || status_error)) && !(status_done && status_error))
  else $error("pg_xfer: inconsistent status bits");

  assert property (@(posedge clk) disable iff (!rst_n)
      event_error |-> status_error && (status_code != `PG_RSP_OKAY))
  else $error("pg_xfer: error event without an error status");

  assert property (@(posedge clk) disable iff (!rst_n) event_done |-> status_done)
  else $error("pg_xfer: done event without done status");

  cover property (@(posedge clk) disable iff (!rst_n)
      request_fire && m_req_write && m_req_last && (m_req_len == 4'hF));
  cover property (@(posedge clk) disable iff (!rst_n)
      request_fire && !m_req_write && (m_req_len == 4'hF));
  cover property (@(posedge clk) disable iff (!rst_n) int'(data_count) == FIFO_DEPTH);
  cover property (@(posedge clk) disable iff (!rst_n) event_error);

  wire unused_inputs = ^{m_rsp_last};

endmodule

bind pg_xfer pg_xfer_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_pg_xfer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_req_valid   (m_req_valid),
    .m_req_ready   (m_req_ready),
    .m_req_addr    (m_req_addr),
    .m_req_write   (m_req_write),
    .m_req_len     (m_req_len),
    .m_req_last    (m_req_last),
    .m_req_wdata   (m_req_wdata),
    .m_req_wstrb   (m_req_wstrb),
    .m_rsp_valid   (m_rsp_valid),
    .m_rsp_ready   (m_rsp_ready),
    .m_rsp_last    (m_rsp_last),
    .direct_ready  (direct_ready),
    .abort         (abort),
    .status_busy   (status_busy),
    .status_done   (status_done),
    .status_error  (status_error),
    .status_aborted(status_aborted),
    .status_code   (status_code),
    .event_done    (event_done),
    .event_error   (event_error),
    .event_aborted (event_aborted),
    .burst_active  (burst_active_reg),
    .reserved      (reserved_reg),
    .data_count    (data_count_reg),
    .data_push     (data_push),
    .data_ready    (data_ready),
    .data_pop      (data_pop || data_discard),
    .data_valid    (data_valid),
    .track_push    (track_push),
    .track_ready   (track_ready),
    .track_valid   (track_valid)
);
