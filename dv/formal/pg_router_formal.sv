`include "pg_defs.vh"

// free environment of the router: decode's contract as assumptions, the properties as
// assertions, one group per CHECK value: 0 issue once, 1 faults, 2 memory order, 3 bound,
// 4 stores kept in unit order, 5 accumulator readers first, 6 covers of the environment,
// 7 one cycle with an empty map, 8 reroutes by mode
module pg_router_formal #(
    parameter int NUM_UNITS = 2,
    parameter int CHECK = 0
) (
    input logic clk,
    input logic advance,
    input logic bundle_valid,
    input logic interlock,
    input logic delay_only,
    input logic [NUM_UNITS-1:0] slot_execute,
    input logic [NUM_UNITS-1:0] slot_idle,
    input logic [NUM_UNITS-1:0] slot_load,
    input logic [NUM_UNITS-1:0] slot_store,
    input logic [NUM_UNITS-1:0] slot_register_write,
    input logic [NUM_UNITS-1:0] slot_acc_read,
    input logic [NUM_UNITS*`PG_ACC_IDX_W-1:0] slot_acc_read_index,
    input logic [NUM_UNITS-1:0] slot_acc_write,
    input logic [NUM_UNITS*`PG_ACC_IDX_W-1:0] slot_acc_write_index,
    input logic [NUM_UNITS*NUM_UNITS-1:0] static_capable,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] slot_forward_a,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] slot_forward_b,
    input logic [4*NUM_UNITS*NUM_UNITS-1:0] fmap_path
);

  localparam int NU = NUM_UNITS;
  localparam int ForwardWidth = 2 * NU;
  localparam int Bound = 2 * NU + 1;

  logic rst_n;
  logic [NU-1:0] unit_load_previous;
  logic [NU*NU-1:0] unit_select;
  logic [NU-1:0] unit_captured;
  logic [NU-1:0] slot_capture;
  logic [NU-1:0] slot_pending;
  logic split;
  logic first;
  logic done;
  logic path_wait;
  logic reroute;

  pg_router #(
      .NUM_UNITS(NU)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .advance             (advance),
      .bundle_valid        (bundle_valid),
      .interlock           (interlock),
      .delay_only          (delay_only),
      .slot_execute        (slot_execute),
      .slot_idle           (slot_idle),
      .slot_load           (slot_load),
      .slot_store          (slot_store),
      .slot_register_write (slot_register_write),
      .slot_acc_read       (slot_acc_read),
      .slot_acc_read_index (slot_acc_read_index),
      .slot_acc_write      (slot_acc_write),
      .slot_acc_write_index(slot_acc_write_index),
      .static_capable      (static_capable),
      .slot_forward_a      (slot_forward_a),
      .slot_forward_b      (slot_forward_b),
      .fmap_path           (fmap_path),
      .unit_load_previous  (unit_load_previous),
      .unit_select         (unit_select),
      .unit_captured       (unit_captured),
      .slot_capture        (slot_capture),
      .slot_pending        (slot_pending),
      .split               (split),
      .first               (first),
      .done                (done),
      .path_wait           (path_wait),
      .reroute             (reroute)
  );

  // reset in the first cycle only
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // bundle tracking

  logic [NU-1:0] slot_issued_now;
  logic [NU-1:0] issued_reg = '0;
  logic leave;
  logic held_reg = 1'b0;
  logic waited_reg = 1'b0;
  logic interlock_met_reg = 1'b0;
  logic [7:0] count_reg = '0;
  logic counted;
  logic [NU-1:0] loads_issued;

  always_comb begin
    slot_issued_now = '0;
    loads_issued = '0;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++)
    if (unit_select[u*NU+s]) begin
      slot_issued_now[s] = 1'b1;
      if (slot_load[s]) loads_issued[u] = 1'b1;
    end
  end

  assign leave   = advance && bundle_valid && done;
  assign counted = advance && bundle_valid && (!interlock || interlock_met_reg || issued_reg != 0);

  logic [NU-1:0] load_previous_reg = '0;
  assign unit_load_previous = load_previous_reg;

  // saved inputs of the bundle in ID
  logic [NU-1:0] saved_execute, saved_idle, saved_load, saved_store, saved_register_write;
  logic [NU-1:0] saved_acc_read, saved_acc_write;
  logic [NU*`PG_ACC_IDX_W-1:0] saved_acc_read_index, saved_acc_write_index;
  logic [NU*NU-1:0] saved_capable;
  logic [NU*ForwardWidth-1:0] saved_forward_a, saved_forward_b;
  logic [4*NU*NU-1:0] saved_fmap;
  logic saved_delay_only;
  logic saved_interlock;
  logic saved_advance;

  always @(posedge clk) begin
    saved_execute <= slot_execute;
    saved_idle <= slot_idle;
    saved_load <= slot_load;
    saved_store <= slot_store;
    saved_register_write <= slot_register_write;
    saved_acc_read <= slot_acc_read;
    saved_acc_write <= slot_acc_write;
    saved_acc_read_index <= slot_acc_read_index;
    saved_acc_write_index <= slot_acc_write_index;
    saved_capable <= static_capable;
    saved_forward_a <= slot_forward_a;
    saved_forward_b <= slot_forward_b;
    saved_fmap <= fmap_path;
    saved_delay_only <= delay_only;
    saved_interlock <= interlock;
    saved_advance <= advance;
    if (!rst_n) begin
      issued_reg <= '0;
      held_reg <= 1'b0;
      interlock_met_reg <= 1'b0;
      count_reg <= '0;
      load_previous_reg <= '0;
    end else begin
      held_reg <= bundle_valid && !leave;
      if (advance) load_previous_reg <= loads_issued;
      if (leave) begin
        issued_reg <= '0;
        interlock_met_reg <= 1'b0;
        count_reg <= '0;
      end else if (advance) begin
        issued_reg <= issued_reg | slot_issued_now;
        if (counted) begin
          interlock_met_reg <= 1'b1;
          count_reg <= count_reg + 8'd1;
        end
      end
    end
  end

  // decode's contract

  logic contract;
  logic stays;
  logic ages;

  always_comb begin
    contract = 1'b1;
    for (int s = 0; s < NU; s++) begin
      if (slot_execute[s] && static_capable[s*NU+:NU] == '0) contract = 1'b0;
      if (slot_idle[s] && slot_execute[s]) contract = 1'b0;
      if ((slot_load[s] || slot_store[s]) && s < NU - 2) contract = 1'b0;
      for (int u = 0; u < NU - 2; u++)
      if ((slot_load[s] || slot_store[s]) && static_capable[s*NU+u]) contract = 1'b0;
      if ((slot_load[s] || slot_store[s] || slot_register_write[s] || slot_acc_read[s] ||
           slot_acc_write[s]) && !slot_execute[s])
        contract = 1'b0;
      if (slot_load[s] && (slot_store[s] || slot_register_write[s])) contract = 1'b0;
      if ((slot_load[s] || slot_store[s]) && (slot_acc_read[s] || slot_acc_write[s]))
        contract = 1'b0;
      if (slot_register_write[s] && slot_acc_write[s]) contract = 1'b0;
      if (slot_acc_read[s] && slot_acc_write[s] &&
          slot_acc_read_index[s*2+:2] != slot_acc_write_index[s*2+:2])
        contract = 1'b0;
      if (slot_store[s] && (slot_register_write[s] || slot_acc_write[s])) contract = 1'b0;
      // every store reads both operands and every load operand A only, so two stores, or two
      // loads, have the same capability
      for (int t = 0; t < NU; t++)
      if ((slot_store[s] && slot_store[t] || slot_load[s] && slot_load[t]) &&
          static_capable[s*NU+:NU] != static_capable[t*NU+:NU])
        contract = 1'b0;
      for (int t = 0; t < NU; t++)
      if (s != t && slot_acc_write[s] && slot_acc_write[t] &&
            slot_acc_write_index[s*2+:2] == slot_acc_write_index[t*2+:2])
        contract = 1'b0;
    end
  end

  // the bundle in ID keeps its fields, and its candidates age by one path per issue cycle
  always_comb begin
    stays = {slot_execute, slot_idle, slot_load, slot_store, slot_register_write, slot_acc_read,
             slot_acc_write, slot_acc_read_index, slot_acc_write_index, static_capable} ==
        {saved_execute, saved_idle, saved_load, saved_store, saved_register_write, saved_acc_read,
         saved_acc_write, saved_acc_read_index, saved_acc_write_index, saved_capable};
    ages = 1'b1;
    if (!saved_advance)
      ages = {slot_forward_a, slot_forward_b} == {saved_forward_a, saved_forward_b};
    else if (!saved_interlock || interlock_met_reg)
      for (int s = 0; s < NU; s++) begin
        if (slot_forward_a[s*ForwardWidth+:NU] != '0 || slot_forward_b[s*ForwardWidth+:NU] != '0)
          ages = 1'b0;
        if ((slot_forward_a[s*ForwardWidth+NU+:NU] & ~saved_forward_a[s*ForwardWidth+:NU]) != '0)
          ages = 1'b0;
        if ((slot_forward_b[s*ForwardWidth+NU+:NU] & ~saved_forward_b[s*ForwardWidth+:NU]) != '0)
          ages = 1'b0;
      end
  end

  logic own_write_after_load;
  assign own_write_after_load = |(slot_execute & slot_register_write & unit_load_previous);

  always @(posedge clk) begin
    if (started) begin
      assume (fmap_path == saved_fmap);
      assume (delay_only == saved_delay_only);
    end
    if (!bundle_valid) assume ({slot_execute, slot_forward_a, slot_forward_b} == '0);
    if (bundle_valid) assume (contract);
    if (held_reg) begin
      assume (bundle_valid);
      assume (stays);
      assume (ages);
      if (interlock_met_reg) assume (!interlock);
    end
    if (bundle_valid && issued_reg == '0 && own_write_after_load) assume (interlock);
  end

  // properties

  function automatic logic at_most_one(logic [NU-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  logic once_ok;
  logic fault_ok;
  logic memory_ok;
  logic exchange_ok;
  logic accumulator_ok;
  logic bound_ok;

  always_comb begin
    once_ok = 1'b1;
    if (!advance && (unit_select != '0 || unit_captured != '0 || slot_capture != '0 || done))
      once_ok = 1'b0;
    if (!bundle_valid && (unit_select != '0 || done)) once_ok = 1'b0;
    for (int u = 0; u < NU; u++) if (!at_most_one(unit_select[u*NU+:NU])) once_ok = 1'b0;
    for (int s = 0; s < NU; s++) begin
      logic [NU-1:0] takers;
      for (int u = 0; u < NU; u++) takers[u] = unit_select[u*NU+s];
      if (!at_most_one(takers)) once_ok = 1'b0;
      if (slot_issued_now[s] && (!slot_execute[s] || issued_reg[s])) once_ok = 1'b0;
    end
    if (advance && done && (issued_reg | slot_issued_now) != slot_execute) once_ok = 1'b0;
  end

  always_comb begin
    fault_ok = 1'b1;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++)
    if (unit_select[u*NU+s]) begin
      if (!static_capable[s*NU+u]) fault_ok = 1'b0;
      if (slot_register_write[s] && unit_load_previous[u]) fault_ok = 1'b0;
      if (!unit_captured[u])
        for (int p = 0; p < NU; p++)
        for (int q = 0; q < 2; q++) begin
          if (slot_forward_a[s*ForwardWidth+q*NU+p] && fmap_path[((2*u+0)*NU+p)*2+q])
            fault_ok = 1'b0;
          if (slot_forward_b[s*ForwardWidth+q*NU+p] && fmap_path[((2*u+1)*NU+p)*2+q])
            fault_ok = 1'b0;
        end
    end
  end

  always_comb begin
    logic [NU-1:0] done_or_now;
    done_or_now = issued_reg | slot_issued_now;
    memory_ok = 1'b1;
    accumulator_ok = 1'b1;
    exchange_ok = 1'b1;
    for (int s = 0; s < NU; s++) begin
      if (slot_store[s] && slot_issued_now[s]) begin
        if ((slot_load & ~done_or_now) != '0) memory_ok = 1'b0;
        for (int t = 0; t < s; t++) if (slot_store[t] && !done_or_now[t]) memory_ok = 1'b0;
      end
      if (slot_acc_write[s] && slot_issued_now[s])
        for (int t = 0; t < NU; t++)
        if (t != s && slot_acc_read[t] && !done_or_now[t] &&
              slot_acc_read_index[t*2+:2] == slot_acc_write_index[s*2+:2])
          accumulator_ok = 1'b0;
    end
    for (int u = 0; u < NU; u++)
    for (int v = 0; v < u; v++)
    for (int s = 0; s < NU; s++)
    for (int t = s + 1; t < NU; t++)
    if (slot_store[s] && slot_store[t] && unit_select[u*NU+s] && unit_select[v*NU+t])
      exchange_ok = 1'b0;
  end

  logic moved;
  always_comb begin
    moved = 1'b0;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++) if (unit_select[u*NU+s] && u != s) moved = 1'b1;
  end

  // with an empty map and every operation capable on its own unit, one cycle on the own units
  logic empty_ok;
  always_comb begin
    logic [NU-1:0] own;
    logic [NU*NU-1:0] identity;
    identity = '0;
    for (int s = 0; s < NU; s++) begin
      own[s] = static_capable[s*NU+s];
      identity[s*NU+s] = slot_execute[s];
    end
    empty_ok = !(counted && fmap_path == '0 && (slot_execute & ~own) == '0) ||
        (done && unit_select == identity);
  end

  // an operation that is not a delayed one moves only in reroute mode, and one per cycle at most
  logic modes_ok;
  always_comb begin
    int moves;
    moves = 0;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++) if (unit_select[u*NU+s] && u != s && !unit_captured[u]) moves++;
    modes_ok = delay_only ? moves == 0 : moves <= 1;
  end

  // a counted cycle that is not the last must leave room for the bundle to finish
  assign bound_ok = !(counted && !done && count_reg + 8'd1 >= Bound);

  always @(posedge clk) begin
    if (started) begin
      if (CHECK == 0) assert (once_ok);
      if (CHECK == 1) assert (fault_ok);
      if (CHECK == 2) assert (memory_ok);
      if (CHECK == 3) assert (bound_ok);
      if (CHECK == 4) assert (exchange_ok);
      if (CHECK == 5) assert (accumulator_ok);
      if (CHECK == 7) assert (empty_ok);
      if (CHECK == 8) assert (modes_ok);
      if (CHECK == 6) begin
        cover (advance && issued_reg != '0 && slot_issued_now != '0);
        cover (advance && issued_reg == '0 && moved);
        cover (advance && path_wait);
        cover (leave && (issued_reg & slot_store) != '0);
        cover (leave && count_reg >= 8'd2);
      end
    end
  end

endmodule
