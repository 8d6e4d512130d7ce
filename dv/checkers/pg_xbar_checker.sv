`include "pg_defs.vh"

module pg_xbar_checker #(
    parameter int NUM_CORES = 4,
    parameter int BURST_GAP = 32
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [              (2*NUM_CORES+2)-1:0] s_req_valid,
    input logic [              (2*NUM_CORES+2)-1:0] s_req_ready,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_AW-1:0] s_req_addr,
    input logic [              (2*NUM_CORES+2)-1:0] s_req_write,
    input logic [(2*NUM_CORES+2)*`PG_BUS_LEN_W-1:0] s_req_len,
    input logic [              (2*NUM_CORES+2)-1:0] s_req_last,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_req_wdata,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_SW-1:0] s_req_wstrb,
    input logic [              (2*NUM_CORES+2)-1:0] s_rsp_valid,
    input logic [              (2*NUM_CORES+2)-1:0] s_rsp_ready,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_rsp_rdata,
    input logic [            (2*NUM_CORES+2)*2-1:0] s_rsp_err,
    input logic [              (2*NUM_CORES+2)-1:0] s_rsp_last,
    input logic [              (2*NUM_CORES+2)-1:0] m_req_valid,
    input logic [              (2*NUM_CORES+2)-1:0] m_req_ready,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_AW-1:0] m_req_addr,
    input logic [              (2*NUM_CORES+2)-1:0] m_req_write,
    input logic [(2*NUM_CORES+2)*`PG_BUS_LEN_W-1:0] m_req_len,
    input logic [              (2*NUM_CORES+2)-1:0] m_req_last,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_DW-1:0] m_req_wdata,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_SW-1:0] m_req_wstrb,
    input logic [              (2*NUM_CORES+2)-1:0] m_rsp_valid,
    input logic [              (2*NUM_CORES+2)-1:0] m_rsp_ready,
    input logic [   (2*NUM_CORES+2)*`PG_BUS_DW-1:0] m_rsp_rdata,
    input logic [            (2*NUM_CORES+2)*2-1:0] m_rsp_err,
    input logic [              (2*NUM_CORES+2)-1:0] m_rsp_last,
    input logic [ (2*NUM_CORES+2)*`PG_AXI_ID_W-1:0] m_req_id,
    input logic [                 `PG_AXI_ID_W-1:0] m_axi_rsp_id
);

  localparam int NumPorts = 2 * NUM_CORES + 2;
  localparam int AxiTarget = 2 * NUM_CORES;
  localparam int ReqW = `PG_BUS_AW + `PG_BUS_LEN_W + `PG_BUS_DW + `PG_BUS_SW + 2;
  localparam int RspW = `PG_BUS_DW + 3;

  function automatic int initiator_of_id(logic [`PG_AXI_ID_W-1:0] id);
    int value;
    value = int'(id);
    if (value < 8) return (value < NUM_CORES) ? value : -1;
    if (value < 16) return (value - 8 < NUM_CORES) ? NUM_CORES + value - 8 : -1;
    if (value == 16) return 2 * NUM_CORES;
    if (value == 17) return 2 * NUM_CORES + 1;
    return -1;
  endfunction

  // Shadow state, written from the port traffic alone. For each initiator
  // it keeps the framing of every request still owed a response, and for
  // each initiator and target the requests that reached the target.
  typedef struct packed {
    logic write;
    logic [`PG_BUS_LEN_W-1:0] len;
  } frame_t;

  frame_t owed_q[NumPorts][$];
  frame_t owed_head[NumPorts];
  int owed_count[NumPorts];
  int rsp_beat[NumPorts];
  logic init_burst_open[NumPorts];
  int at_target[NumPorts][NumPorts];
  int route_q[NumPorts][$];
  logic tgt_burst_open[NumPorts];
  logic [`PG_AXI_ID_W-1:0] tgt_burst_id[NumPorts];
  logic [`PG_BUS_LEN_W-1:0] tgt_burst_len[NumPorts];
  int tgt_beat[NumPorts];

  // every request beat, kept per initiator until a target takes it, and per request the beats
  // accepted and delivered, numbered by request
  typedef struct packed {
    logic [ReqW-1:0] payload;
    int request;
  } beat_t;

  beat_t beat_q[NumPorts][$];
  logic [ReqW-1:0] s_beat[NumPorts];
  logic [ReqW-1:0] m_beat[NumPorts];

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      s_beat[port] = {
        s_req_addr[port*`PG_BUS_AW+:`PG_BUS_AW],
        s_req_write[port],
        s_req_len[port*`PG_BUS_LEN_W+:`PG_BUS_LEN_W],
        s_req_last[port],
        s_req_wdata[port*`PG_BUS_DW+:`PG_BUS_DW],
        s_req_wstrb[port*`PG_BUS_SW+:`PG_BUS_SW]
      };
      m_beat[port] = {
        m_req_addr[port*`PG_BUS_AW+:`PG_BUS_AW],
        m_req_write[port],
        m_req_len[port*`PG_BUS_LEN_W+:`PG_BUS_LEN_W],
        m_req_last[port],
        m_req_wdata[port*`PG_BUS_DW+:`PG_BUS_DW],
        m_req_wstrb[port*`PG_BUS_SW+:`PG_BUS_SW]
      };
    end
  end
  int request_count[NumPorts];
  int answered_count[NumPorts];
  int beats_of[NumPorts][int];
  int delivered_of[NumPorts][int];
  logic [NumPorts-1:0] beat_wrong;
  logic [NumPorts-1:0] beat_extra;
  logic [NumPorts-1:0] request_torn;
  logic [NumPorts-1:0] dropped_not_error;

  logic [NumPorts-1:0] rsp_unowed;
  logic [NumPorts-1:0] rsp_last_wrong;
  logic [NumPorts-1:0] burst_split;
  logic [NumPorts-1:0] burst_last_wrong;
  logic [NumPorts-1:0] second_target;
  logic [NumPorts-1:0] unknown_id;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      int src;
      rsp_unowed[port] = s_rsp_valid[port] && owed_count[port] == 0;
      rsp_last_wrong[port] = s_rsp_valid[port] && owed_count[port] != 0 &&
          s_rsp_last[port] != (owed_head[port].write || rsp_beat[port] == int'(owed_head[port].len));

      burst_split[port] = 1'b0;
      burst_last_wrong[port] = 1'b0;
      second_target[port] = 1'b0;
      unknown_id[port] = 1'b0;
      src = initiator_of_id(m_req_id[port*`PG_AXI_ID_W+:`PG_AXI_ID_W]);
      if (m_req_valid[port] && m_req_ready[port]) begin
        unknown_id[port] = (src < 0);
        if (tgt_burst_open[port]) begin
          burst_split[port] = !m_req_write[port] ||
              m_req_id[port*`PG_AXI_ID_W+:`PG_AXI_ID_W] != tgt_burst_id[port] ||
              m_req_len[port*`PG_BUS_LEN_W+:`PG_BUS_LEN_W] != tgt_burst_len[port];
          burst_last_wrong[port] = m_req_last[port] != (tgt_beat[port] == int'(tgt_burst_len[port]));
        end else begin
          burst_last_wrong[port] = m_req_write[port] ?
              (m_req_last[port] != (m_req_len[port*`PG_BUS_LEN_W+:`PG_BUS_LEN_W] == 0)) : !m_req_last[port];
          if (src >= 0) begin
            for (int other = 0; other < NumPorts; other++) begin
              if (other != port && at_target[src][other] != 0) second_target[port] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Shadow state is written with blocking assignments, so that a request
  // and a response of one pair in the same cycle both count.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        owed_q[port].delete();
        route_q[port].delete();
        owed_count[port] = 0;
        rsp_beat[port] = 0;
        init_burst_open[port] = 1'b0;
        tgt_burst_open[port] = 1'b0;
        tgt_beat[port] = 0;
        for (int other = 0; other < NumPorts; other++) at_target[port][other] = 0;
        beat_q[port].delete();
        beats_of[port].delete();
        delivered_of[port].delete();
        request_count[port] = 0;
        answered_count[port] = 0;
      end
      beat_wrong = '0;
      beat_extra = '0;
      request_torn = '0;
      dropped_not_error = '0;
    end else begin
      beat_wrong = '0;
      beat_extra = '0;
      request_torn = '0;
      dropped_not_error = '0;
      for (int port = 0; port < NumPorts; port++) begin
        int src;
        int dst;

        // initiator side
        if (s_rsp_valid[port] && s_rsp_ready[port] && owed_q[port].size() != 0) begin
          if (s_rsp_last[port]) begin
            int request;
            request = answered_count[port];
            if (delivered_of[port].exists(request) && delivered_of[port][request] != 0 &&
                delivered_of[port][request] != beats_of[port][request])
              request_torn[port] = 1'b1;
            if ((!delivered_of[port].exists(request) || delivered_of[port][request] == 0) &&
                s_rsp_err[port*2+:2] != `PG_RSP_DECERR)
              dropped_not_error[port] = 1'b1;
            beats_of[port].delete(request);
            delivered_of[port].delete(request);
            answered_count[port] = answered_count[port] + 1;
            void'(owed_q[port].pop_front());
            rsp_beat[port] = 0;
          end else begin
            rsp_beat[port] = rsp_beat[port] + 1;
          end
        end
        if (s_req_valid[port] && s_req_ready[port]) begin
          if (!init_burst_open[port]) begin
            owed_q[port].push_back('{write: s_req_write[port],
                                   len: s_req_len[port*`PG_BUS_LEN_W+:`PG_BUS_LEN_W]});
            beats_of[port][request_count[port]] = 0;
            delivered_of[port][request_count[port]] = 0;
            request_count[port] = request_count[port] + 1;
          end
          beat_q[port].push_back('{payload: s_beat[port], request: request_count[port] - 1});
          beats_of[port][request_count[port]-1] = beats_of[port][request_count[port]-1] + 1;
          if (s_req_write[port]) init_burst_open[port] = !s_req_last[port];
        end
        owed_count[port] = owed_q[port].size();
        if (owed_count[port] != 0) owed_head[port] = owed_q[port][0];

        // target side
        if (m_req_valid[port] && m_req_ready[port]) begin
          src = initiator_of_id(m_req_id[port*`PG_AXI_ID_W+:`PG_AXI_ID_W]);
          if (src >= 0) begin
            // The beat must be the oldest one still owed, unless whole requests before it
            // were dropped, which their answers must then show as DECERR. The error answer
            // may reach the initiator port only after a later request has reached a target.
            int found;
            found = -1;
            for (int index = 0; index < beat_q[src].size() && found < 0; index++) begin
              // beats of a request that was already answered were dropped, and a later request
              // may repeat their payload
              if (!delivered_of[src].exists(beat_q[src][index].request)) continue;
              if (beat_q[src][index].payload === m_beat[port]) found = index;
              else if (delivered_of[src].exists(beat_q[src][index].request) &&
                       delivered_of[src][beat_q[src][index].request] != 0)
                break;
            end
            if (found < 0 && beat_q[src].size() == 0) begin
              beat_extra[port] = 1'b1;
            end else if (found < 0 || (found > 0 && beat_q[src][found-1].request == beat_q[src][found].request)) begin
              beat_wrong[port] = 1'b1;
            end else begin
              for (int index = 0; index < found; index++) void'(beat_q[src].pop_front());
              delivered_of[src][beat_q[src][0].request] = delivered_of[src][beat_q[src][0].request] + 1;
              if (delivered_of[src][beat_q[src][0].request] > beats_of[src][beat_q[src][0].request])
                beat_extra[port] = 1'b1;
              void'(beat_q[src].pop_front());
            end
          end
          if (!tgt_burst_open[port] && src >= 0) begin
            at_target[src][port] = at_target[src][port] + 1;
            if (port != AxiTarget) route_q[port].push_back(src);
            tgt_burst_id[port]  = m_req_id[port*`PG_AXI_ID_W+:`PG_AXI_ID_W];
            tgt_burst_len[port] = m_req_len[port*`PG_BUS_LEN_W+:`PG_BUS_LEN_W];
          end
          if (m_req_write[port] && !m_req_last[port]) begin
            tgt_beat[port] = tgt_burst_open[port] ? tgt_beat[port] + 1 : 1;
            tgt_burst_open[port] = 1'b1;
          end else begin
            tgt_burst_open[port] = 1'b0;
            tgt_beat[port] = 0;
          end
        end
        if (m_rsp_valid[port] && m_rsp_ready[port] && m_rsp_last[port]) begin
          dst = -1;
          if (port == AxiTarget) begin
            dst = initiator_of_id(m_axi_rsp_id);
          end else if (route_q[port].size() != 0) begin
            dst = route_q[port].pop_front();
          end
          if (dst >= 0) at_target[dst][port] = at_target[dst][port] - 1;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // every beat reaches one target unchanged and in order, and a request is delivered whole or
  // answered with DECERR
  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_wrong == '0)
  else $error("a_beat_in_order");
  a_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) beat_extra == '0)
  else $error("a_beat_once");
  a_request_whole :
  assert property (@(posedge clk) disable iff (!rst_n) request_torn == '0)
  else $error("a_request_whole");
  a_dropped_decerr :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_not_error == '0)
  else $error("a_dropped_decerr");

  genvar port;
  generate
    for (port = 0; port < NumPorts; port++) begin : g_port
      wire [ReqW-1:0] s_req_payload = s_beat[port];
      wire [RspW-1:0] s_rsp_payload = {
        s_rsp_rdata[port*`PG_BUS_DW+:`PG_BUS_DW], s_rsp_err[port*2+:2], s_rsp_last[port]
      };
      wire [ReqW+`PG_AXI_ID_W-1:0] m_req_payload = {
        m_beat[port], m_req_id[port*`PG_AXI_ID_W+:`PG_AXI_ID_W]
      };
      wire [RspW-1:0] m_rsp_payload = {
        m_rsp_rdata[port*`PG_BUS_DW+:`PG_BUS_DW], m_rsp_err[port*2+:2], m_rsp_last[port]
      };

      // Previous payloads are kept in registers here, because $stable and
      // $past inside a generate loop gave false failures in Verilator 5.052.
      logic [ReqW-1:0] s_req_prev;
      logic [RspW-1:0] s_rsp_prev;
      logic [ReqW+`PG_AXI_ID_W-1:0] m_req_prev;
      logic [RspW-1:0] m_rsp_prev;
      logic s_req_held;
      logic s_rsp_held;
      logic m_req_held;
      logic m_rsp_held;
      logic reset_before;

      // starts clear, so a random start state cannot fake a reset cycle
      initial reset_before = 1'b0;

      always @(posedge clk) begin
        s_req_prev   <= s_req_payload;
        s_rsp_prev   <= s_rsp_payload;
        m_req_prev   <= m_req_payload;
        m_rsp_prev   <= m_rsp_payload;
        s_req_held   <= rst_n && s_req_valid[port] && !s_req_ready[port];
        s_rsp_held   <= rst_n && s_rsp_valid[port] && !s_rsp_ready[port];
        m_req_held   <= rst_n && m_req_valid[port] && !m_req_ready[port];
        m_rsp_held   <= rst_n && m_rsp_valid[port] && !m_rsp_ready[port];
        reset_before <= !rst_n;
      end

      // handshakes driven by the crossbar
      a_s_rsp_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_rsp_held |-> s_rsp_valid[port] && s_rsp_payload === s_rsp_prev)
      else $error("a_s_rsp_hold port %0d", port);
      a_m_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_req_held |-> m_req_valid[port] && m_req_payload === m_req_prev)
      else $error("a_m_req_hold port %0d", port);

      // handshakes driven by the neighbours
      a_s_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_req_held |-> s_req_valid[port] && s_req_payload === s_req_prev)
      else $error("a_s_req_hold port %0d", port);
      a_m_rsp_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_held |-> m_rsp_valid[port] && m_rsp_payload === m_rsp_prev)
      else $error("a_m_rsp_hold port %0d", port);

      // Checked from the second reset cycle, because a synchronous reset
      // only takes effect at the first reset edge.
      a_quiet_in_reset :
      assert property (@(posedge clk) !rst_n && reset_before |->
          !s_req_ready[port] && !s_rsp_valid[port] && !m_req_valid[port] && !m_rsp_ready[port])
      else $error("a_quiet_in_reset port %0d", port);

      // responses in request order, framed per request
      a_rsp_owed :
      assert property (@(posedge clk) disable iff (!rst_n) !rsp_unowed[port])
      else $error("a_rsp_owed port %0d", port);
      a_rsp_last :
      assert property (@(posedge clk) disable iff (!rst_n) !rsp_last_wrong[port])
      else $error("a_rsp_last port %0d", port);

      // write bursts kept together at the target
      a_burst_together :
      assert property (@(posedge clk) disable iff (!rst_n) !burst_split[port])
      else $error("a_burst_together port %0d", port);
      a_burst_last :
      assert property (@(posedge clk) disable iff (!rst_n) !burst_last_wrong[port])
      else $error("a_burst_last port %0d", port);

      // one target at a time per initiator
      a_one_target :
      assert property (@(posedge clk) disable iff (!rst_n) !second_target[port])
      else $error("a_one_target port %0d", port);
      a_known_id :
      assert property (@(posedge clk) disable iff (!rst_n) !unknown_id[port])
      else $error("a_known_id port %0d", port);
      a_req_id :
      assert property (@(posedge clk) disable iff (!rst_n) m_req_valid[port] |-> initiator_of_id(
          m_req_id[port*`PG_AXI_ID_W+:`PG_AXI_ID_W]
      ) >= 0)
      else $error("a_req_id port %0d", port);

      // Bounded progress: a target locked to a write burst sees the next
      // beat within BURST_GAP cycles, so no initiator parks it mid-burst.
      logic burst_locked;
      int burst_gap;

      always @(posedge clk) begin
        if (!rst_n) begin
          burst_locked <= 1'b0;
          burst_gap <= 0;
        end else begin
          if (m_req_valid[port] && m_req_ready[port]) burst_locked <= m_req_write[port] && !m_req_last[port];
          burst_gap <= (burst_locked && !m_req_valid[port]) ? burst_gap + 1 : 0;
        end
      end

      a_burst_progress :
      assert property (@(posedge clk) disable iff (!rst_n) burst_gap <= BURST_GAP)
      else $error("a_burst_progress port %0d", port);

      c_burst_wait :
      cover property (@(posedge clk) disable iff (!rst_n)
          m_req_valid[port] && !m_req_ready[port] && m_req_write[port] && !m_req_last[port]);
    end
  endgenerate

  a_axi_rsp_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid[AxiTarget] |-> initiator_of_id(
      m_axi_rsp_id
  ) >= 0)

  else $error("a_axi_rsp_id");

endmodule

bind pg_xbar pg_xbar_checker #(
    .NUM_CORES(NUM_CORES)
) u_pg_xbar_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_req_valid (s_req_valid),
    .s_req_ready (s_req_ready),
    .s_req_addr  (s_req_addr),
    .s_req_write (s_req_write),
    .s_req_len   (s_req_len),
    .s_req_last  (s_req_last),
    .s_req_wdata (s_req_wdata),
    .s_req_wstrb (s_req_wstrb),
    .s_rsp_valid (s_rsp_valid),
    .s_rsp_ready (s_rsp_ready),
    .s_rsp_rdata (s_rsp_rdata),
    .s_rsp_err   (s_rsp_err),
    .s_rsp_last  (s_rsp_last),
    .m_req_valid (m_req_valid),
    .m_req_ready (m_req_ready),
    .m_req_addr  (m_req_addr),
    .m_req_write (m_req_write),
    .m_req_len   (m_req_len),
    .m_req_last  (m_req_last),
    .m_req_wdata (m_req_wdata),
    .m_req_wstrb (m_req_wstrb),
    .m_rsp_valid (m_rsp_valid),
    .m_rsp_ready (m_rsp_ready),
    .m_rsp_rdata (m_rsp_rdata),
    .m_rsp_err   (m_rsp_err),
    .m_rsp_last  (m_rsp_last),
    .m_req_id    (m_req_id),
    .m_axi_rsp_id(m_axi_rsp_id)
);

// Arbitration of one target: an initiator that is a candidate at every burst start is granted
// before NUM_INIT - 1 bursts of other initiators have started.
module pg_xbar_grant_checker #(
    parameter int NUM_INIT = 10
) (
    input logic                clk,
    input logic                rst_n,
    input logic                lock_reg,
    input logic [NUM_INIT-1:0] candidate,
    input logic [NUM_INIT-1:0] grant
);

  logic burst_start;
  int passed[NUM_INIT];

  assign burst_start = !lock_reg && grant != '0;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INIT; i++) begin
      if (!rst_n) passed[i] <= 0;
      else if (burst_start) passed[i] <= (grant[i] || !candidate[i]) ? 0 : passed[i] + 1;
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("a_grant_onehot");
  a_grant_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~candidate) == '0)
  else $error("a_grant_candidate");

  for (genvar i = 0; i < NUM_INIT; i++) begin : g_fair
    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed[i] <= NUM_INIT - 1)
    else $error("a_grant_bound initiator %0d", i);
  end

endmodule

bind pg_xbar_target pg_xbar_grant_checker #(
    .NUM_INIT(NUM_INIT)
) u_pg_xbar_grant_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .lock_reg (lock_reg),
    .candidate(candidate),
    .grant    (grant)
);
