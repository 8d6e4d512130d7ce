// the search alone, with the capability matrices of the bundle as free inputs held through a
// search, and prep's guarantees about them as assumptions. CHECK 0 placement, 1 the parts of
// the step bound, 2 covers
module pg_engine_search_formal #(
    parameter int NUM_UNITS = 2,
    parameter int CHECK = 0
) (
    input logic clk,
    input logic step_enable,
    input logic start,
    input logic [NUM_UNITS*NUM_UNITS-1:0] cap_stay,
    input logic [NUM_UNITS*NUM_UNITS-1:0] cap_move,
    input logic [NUM_UNITS-1:0] slot_nop,
    input logic [NUM_UNITS-1:0] slot_store,
    input logic control_slot
);

  localparam int NU = NUM_UNITS;
  localparam int IW = 3;

  logic rst_n;
  logic [NU-1:0] unit_node;
  logic busy;
  logic done;
  logic failed;
  logic [NU*IW-1:0] placement;

  assign unit_node = {{(NU - 1) {1'b1}}, !control_slot};

  pg_engine_search #(
      .NUM_UNITS(NU)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .step_enable(step_enable),
      .start      (start),
      .cap_stay   (cap_stay),
      .cap_move   (cap_move),
      .slot_nop   (slot_nop),
      .slot_store (slot_store),
      .unit_node  (unit_node),
      .busy       (busy),
      .done       (done),
      .failed     (failed),
      .placement  (placement)
  );

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // bundle of the search, saved at its start
  logic searched_reg = 1'b0;
  logic [NU*NU-1:0] saved_stay, saved_move;
  logic [NU-1:0] saved_nop, saved_store;
  logic saved_control;
  logic begins;

  assign begins = step_enable && start && !busy;

  always @(posedge clk) begin
    if (begins) begin
      saved_stay <= cap_stay;
      saved_move <= cap_move;
      saved_nop <= slot_nop;
      saved_store <= slot_store;
      saved_control <= control_slot;
    end
    if (!rst_n) begin
      searched_reg <= 1'b0;
    end else if (begins) begin
      searched_reg <= 1'b1;
    end
  end

  // prep's guarantees
  logic contract;
  always_comb begin
    contract = 1'b1;
    for (int o = 0; o < NU; o++) begin
      if ((cap_move[o*NU+:NU] & ~cap_stay[o*NU+:NU]) != '0) contract = 1'b0;
      if (slot_nop[o] && (cap_stay[o*NU+:NU] != '1 || cap_move[o*NU+:NU] != '1)) contract = 1'b0;
      if (slot_nop[o] && slot_store[o]) contract = 1'b0;
      if (slot_store[o] && o < NU - 2) contract = 1'b0;
      for (int v = 0; v < NU - 2; v++) if (slot_store[o] && cap_stay[o*NU+v]) contract = 1'b0;
    end
    if (control_slot && (slot_nop[0] || slot_store[0])) contract = 1'b0;
  end

  always @(posedge clk) begin
    assume (contract);
    if (busy)
      assume ({cap_stay, cap_move, slot_nop, slot_store, control_slot} ==
              {saved_stay, saved_move, saved_nop, saved_store, saved_control});
  end

  // properties, on the placement that the engine takes when done, against the bundle searched

  logic permutation_ok;
  logic capable_ok;
  logic store_order_ok;
  logic failed_ok;

  always_comb begin
    logic [NU-1:0] seen;
    seen = '0;
    permutation_ok = 1'b1;
    for (int u = 0; u < NU; u++) begin
      logic [IW-1:0] op;
      op = placement[u*IW+:IW];
      if (int'(op) >= NU) permutation_ok = 1'b0;
      else seen[op] = 1'b1;
      if ((u == 0 && saved_control) && int'(op) != u) permutation_ok = 1'b0;
    end
    if (seen != '1) permutation_ok = 1'b0;
  end

  always_comb begin
    capable_ok = 1'b1;
    store_order_ok = 1'b1;
    failed_ok = 1'b1;
    for (int u = 0; u < NU; u++) begin
      logic [IW-1:0] op;
      op = placement[u*IW+:IW];
      if (!(u == 0 && saved_control) && int'(op) < NU && !saved_nop[op])
        if (int'(op) == u ? !saved_stay[op*NU+u] : !saved_move[op*NU+u]) capable_ok = 1'b0;
      if (int'(op) != u) failed_ok = 1'b0;
      for (int v = u + 1; v < NU; v++) begin
        logic [IW-1:0] later;
        later = placement[v*IW+:IW];
        if (int'(op) < NU && int'(later) < NU && saved_store[op] && saved_store[later] && op > later)
          store_order_ok = 1'b0;
      end
    end
  end

  // the bound in parts: a round ends within NU expansions, a search ends within NU rounds,
  // and every operation the search has moved stays capable where it is
  logic [3:0] expansions_reg = '0;
  logic [3:0] rounds_reg = '0;
  logic expanding;
  logic round_found;
  logic moved_ok;
  logic [3:0] faulted_count;

  assign expanding = busy && dut.state_reg == 2'd2;
  assign round_found = step_enable && expanding && dut.found;

  always @(posedge clk) begin
    if (!rst_n || begins) begin
      expansions_reg <= '0;
      rounds_reg <= '0;
    end else if (step_enable && busy) begin
      if (dut.state_reg == 2'd1) expansions_reg <= '0;
      else if (expanding && expansions_reg != 4'hf) expansions_reg <= expansions_reg + 4'd1;
      if (round_found && rounds_reg != 4'hf) rounds_reg <= rounds_reg + 4'd1;
    end
  end

  always_comb begin
    moved_ok = 1'b1;
    faulted_count = '0;
    for (int u = 0; u < NU; u++) begin
      logic [IW-1:0] op;
      op = placement[u*IW+:IW];
      if (int'(op) != u && int'(op) < NU && !saved_nop[op] && !saved_move[op*NU+u]) moved_ok = 1'b0;
      faulted_count = faulted_count + 4'(dut.faulted[u]);
    end
  end

  // a failed search, a rotation with no NOP, a changed bundle with a store and a search in
  // round NU - 1 must be reachable
  logic rotated;
  always_comb begin
    rotated = 1'b1;
    for (int u = 0; u < NU; u++) if (int'(placement[u*IW+:IW]) == u || saved_nop[placement[u*IW+:IW]]) rotated = 1'b0;
  end
  logic finished;
  assign finished = started && searched_reg && !busy && done;

  always @(posedge clk) begin
    if (CHECK == 0 && started && searched_reg) begin
      assert (permutation_ok);
      assert (store_order_ok);
      assert (moved_ok);
      if (!busy && done) begin
        assert (failed || capable_ok);
        assert (!failed || failed_ok);
      end
    end
    if (CHECK == 1 && started && searched_reg && busy) begin
      assert (int'(expansions_reg) <= NU);
      assert (int'(rounds_reg) + int'(faulted_count) <= NU);
      assert (moved_ok);
    end
    if (CHECK == 2) begin
      cover (finished && failed);
      cover (finished && !failed && rotated);
      cover (finished && !failed && saved_store != '0 && !failed_ok);
      cover (started && busy && int'(rounds_reg) == NU - 2 && expansions_reg != 0);
    end
  end

endmodule
