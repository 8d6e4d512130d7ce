`include "pg_defs.vh"

module pg_engine_checker #(
    parameter int IN_DEPTH = 4,
    parameter int NUM_UNITS = 6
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
    input logic                     search_busy,
    input logic                     emit_step,
    input logic                     prep_illegal,
    input logic                     search_failed,
    input logic [  3*NUM_UNITS-1:0] search_placement,
    input logic [NUM_UNITS*NUM_UNITS-1:0] prep_cap_stay,
    input logic [NUM_UNITS*NUM_UNITS-1:0] prep_cap_move,
    input logic [    NUM_UNITS-1:0] prep_nop,
    input logic [    NUM_UNITS-1:0] prep_store,
    input logic [    NUM_UNITS-1:0] prep_node,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] out_bundle,
    input logic                     out_marked,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] bundle_reg
);

  localparam int NU = NUM_UNITS;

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

  // search result of every bundle: a permutation with the control slot in place, every
  // operation on a unit that can execute it, stores kept in slot order, and a failed search
  // leaving the bundle as it was
  logic placement_ok;
  logic capable_ok;
  logic store_order_ok;
  logic identity;
  logic out_permuted;

  always_comb begin
    logic [NU-1:0] seen;
    seen = '0;
    placement_ok = 1'b1;
    capable_ok = 1'b1;
    store_order_ok = 1'b1;
    identity = 1'b1;
    for (int u = 0; u < NU; u++) begin
      int op;
      op = int'(search_placement[3*u+:3]);
      if (op >= NU) placement_ok = 1'b0;
      else begin
        seen[op] = 1'b1;
        if (prep_node[u] && !prep_nop[op] &&
            (op == u ? !prep_cap_stay[op*NU+u] : !prep_cap_move[op*NU+u]))
          capable_ok = 1'b0;
        for (int v = u + 1; v < NU; v++)
        if (int'(search_placement[3*v+:3]) < NU && prep_store[op] &&
            prep_store[search_placement[3*v+:3]] && op > int'(search_placement[3*v+:3]))
          store_order_ok = 1'b0;
      end
      if (!prep_node[u] && op != u) placement_ok = 1'b0;
      if (op != u) identity = 1'b0;
    end
    if (seen != '1) placement_ok = 1'b0;
    out_permuted = 1'b1;
    for (int u = 0; u < NU; u++) begin
      int op;
      op = int'(search_placement[3*u+:3]);
      if (op < NU && out_bundle[u*`PG_SLOT_W+:`PG_SLOT_W] != bundle_reg[op*`PG_SLOT_W+:`PG_SLOT_W])
        out_permuted = 1'b0;
    end
  end

  wire searched = emit_step && !prep_illegal;

  a_search_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) searched |-> placement_ok)
  else $error("a_search_permutation");
  a_search_capable :
  assert property (@(posedge clk) disable iff (!rst_n) searched && !search_failed |-> capable_ok)
  else $error("a_search_capable");
  a_search_store_order :
  assert property (@(posedge clk) disable iff (!rst_n) searched |-> store_order_ok)
  else $error("a_search_store_order");
  a_search_failed_identity :
  assert property (@(posedge clk) disable iff (!rst_n) searched && search_failed |-> identity)
  else $error("a_search_failed_identity");
  a_marked_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) out_push && out_marked |-> out_bundle === bundle_reg)
  else $error("a_marked_unchanged");
  a_out_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) out_push && searched |-> out_permuted)
  else $error("a_out_permutation");

  // a search ends within NU rounds of one start step and at most NU expansions each
  int search_steps;
  always_ff @(posedge clk) begin
    if (!rst_n || !search_busy) search_steps <= 0;
    else if (step_enable) search_steps <= search_steps + 1;
  end

  a_search_bound :
  assert property (@(posedge clk) disable iff (!rst_n) search_steps <= (NU + 1) * (NU + 2))
  else $error("a_search_bound");

  cover property (@(posedge clk) disable iff (!rst_n) searched && !search_failed && !identity);
  cover property (@(posedge clk) disable iff (!rst_n) searched && search_failed);
  cover property (@(posedge clk) disable iff (!rst_n) done && !error);
  cover property (@(posedge clk) disable iff (!rst_n) done && error);
  cover property (@(posedge clk) disable iff (!rst_n) int'(credit) == IN_DEPTH);

endmodule

bind pg_engine pg_engine_checker #(
    .IN_DEPTH (IN_DEPTH),
    .NUM_UNITS(NUM_UNITS)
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
    .search_busy(search_busy),
    .emit_step(emit_step),
    .prep_illegal(prep_illegal),
    .search_failed(search_failed),
    .search_placement(search_placement),
    .prep_cap_stay(prep_cap_stay),
    .prep_cap_move(prep_cap_move),
    .prep_nop(prep_nop),
    .prep_store(prep_store),
    .prep_node(prep_node),
    .out_bundle(out_data[OUT_W-1-:BUNDLE_W]),
    .out_marked(out_data[0]),
    .bundle_reg(bundle_reg)
);
