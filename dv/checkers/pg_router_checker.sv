`include "pg_defs.vh"

module pg_router_checker #(
    parameter int NUM_UNITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic bundle_valid,
    input logic interlock,
    input logic delay_only,
    input logic [NUM_UNITS-1:0] slot_execute,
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
    input logic [4*NUM_UNITS*NUM_UNITS-1:0] fmap_path,
    input logic [NUM_UNITS-1:0] unit_load_previous,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_select,
    input logic [NUM_UNITS-1:0] unit_captured,
    input logic [NUM_UNITS-1:0] slot_capture,
    input logic done
);

  localparam int NU = NUM_UNITS;
  localparam int ForwardWidth = 2 * NU;
  localparam int Bound = 2 * NU + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // slots issued so far by the bundle in ID
  logic [NU-1:0] slot_issued_now;
  logic [NU-1:0] issued_reg;
  logic [NU-1:0] issued_or_now;
  logic interlock_met_reg;
  logic [7:0] count_reg;
  logic leave;
  logic counted;

  always_comb begin
    slot_issued_now = '0;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++) if (unit_select[u*NU+s]) slot_issued_now[s] = 1'b1;
  end

  assign issued_or_now = issued_reg | slot_issued_now;
  assign leave = advance && bundle_valid && done;
  assign counted = advance && bundle_valid && (!interlock || interlock_met_reg || issued_reg != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || leave) begin
      issued_reg <= '0;
      interlock_met_reg <= 1'b0;
      count_reg <= '0;
    end else if (advance) begin
      issued_reg <= issued_or_now;
      if (counted) begin
        interlock_met_reg <= 1'b1;
        count_reg <= count_reg + 8'd1;
      end
    end
  end

  // every operation issues exactly once
  logic select_unique;
  logic capability_ok;
  logic paths_ok;
  logic write_port_ok;
  logic loads_first;
  logic stores_in_order;
  logic stores_kept;
  logic accumulators_in_order;
  logic moved;

  always_comb begin
    moved = 1'b0;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++) if (unit_select[u*NU+s] && u != s) moved = 1'b1;
  end

  always_comb begin
    select_unique = 1'b1;
    for (int u = 0; u < NU; u++) if (!$onehot0(unit_select[u*NU+:NU])) select_unique = 1'b0;
    for (int s = 0; s < NU; s++) begin
      logic [NU-1:0] takers;
      for (int u = 0; u < NU; u++) takers[u] = unit_select[u*NU+s];
      if (!$onehot0(takers)) select_unique = 1'b0;
    end
  end

  a_idle_without_advance :
  assert property (!advance |-> unit_select == '0 && unit_captured == '0 && slot_capture == '0 && !done);

  a_no_issue_without_bundle :
  assert property (!bundle_valid |-> unit_select == '0 && !done);

  a_one_slot_per_unit_and_unit_per_slot :
  assert property (select_unique);

  a_issue_only_operations :
  assert property ((slot_issued_now & ~slot_execute) == '0);

  a_issue_once :
  assert property ((slot_issued_now & issued_reg) == '0);

  a_every_operation_issued :
  assert property (leave |-> issued_or_now == slot_execute);

  // nothing reaches a faulty operator, read-port mux or forwarding path
  always_comb begin
    capability_ok = 1'b1;
    paths_ok = 1'b1;
    write_port_ok = 1'b1;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++)
    if (unit_select[u*NU+s]) begin
      if (!static_capable[s*NU+u]) capability_ok = 1'b0;
      if (slot_register_write[s] && unit_load_previous[u]) write_port_ok = 1'b0;
      if (!unit_captured[u])
        for (int p = 0; p < NU; p++)
        for (int q = 0; q < 2; q++) begin
          if (slot_forward_a[s*ForwardWidth+q*NU+p] && fmap_path[((2*u+0)*NU+p)*2+q])
            paths_ok = 1'b0;
          if (slot_forward_b[s*ForwardWidth+q*NU+p] && fmap_path[((2*u+1)*NU+p)*2+q])
            paths_ok = 1'b0;
        end
    end
  end

  a_static_capability :
  assert property (capability_ok);

  a_healthy_paths :
  assert property (paths_ok);

  a_write_port_after_load :
  assert property (write_port_ok);

  // memory and accumulator order of the bundle
  always_comb begin
    loads_first = 1'b1;
    stores_in_order = 1'b1;
    stores_kept = 1'b1;
    accumulators_in_order = 1'b1;
    for (int s = 0; s < NU; s++) begin
      if (slot_store[s] && slot_issued_now[s]) begin
        if ((slot_load & ~issued_or_now) != '0) loads_first = 1'b0;
        for (int t = 0; t < s; t++) if (slot_store[t] && !issued_or_now[t]) stores_in_order = 1'b0;
      end
      if (slot_acc_write[s] && slot_issued_now[s])
        for (int t = 0; t < NU; t++)
        if (t != s && slot_acc_read[t] && !issued_or_now[t] &&
              slot_acc_read_index[t*2+:2] == slot_acc_write_index[s*2+:2])
          accumulators_in_order = 1'b0;
    end
    for (int u = 0; u < NU; u++)
    for (int v = 0; v < u; v++)
    for (int s = 0; s < NU; s++)
    for (int t = s + 1; t < NU; t++)
    if (slot_store[s] && slot_store[t] && unit_select[u*NU+s] && unit_select[v*NU+t])
      stores_kept = 1'b0;
  end

  a_loads_before_stores :
  assert property (loads_first);

  a_stores_in_slot_order :
  assert property (stores_in_order);

  a_stores_not_exchanged :
  assert property (stores_kept);

  a_accumulator_readers_first :
  assert property (accumulators_in_order);

  // with an empty map and every operation capable on its own unit, one cycle on the own units
  logic own_only;
  logic [NU*NU-1:0] identity;
  always_comb begin
    own_only = 1'b1;
    identity = '0;
    for (int s = 0; s < NU; s++) begin
      if (slot_execute[s] && !static_capable[s*NU+s]) own_only = 1'b0;
      identity[s*NU+s] = slot_execute[s];
    end
  end

  a_empty_map_one_cycle :
  assert property (counted && fmap_path == '0 && own_only |-> done && unit_select == identity);

  // an operation that is not a delayed one moves only in reroute mode, and one per cycle at most
  int reroutes;
  always_comb begin
    reroutes = 0;
    for (int u = 0; u < NU; u++)
    for (int s = 0; s < NU; s++) if (unit_select[u*NU+s] && u != s && !unit_captured[u]) reroutes++;
  end

  a_reroute_by_mode :
  assert property (delay_only ? reroutes == 0 : reroutes <= 1);

  // the bundle leaves ID within the bound once its interlocks are met
  a_issue_bound :
  assert property (counted && !done |-> count_reg + 8'd1 < Bound);

  c_split :
  cover property (advance && issued_reg != '0 && slot_issued_now != '0);

  c_moved :
  cover property (advance && issued_reg == '0 && moved);

endmodule

bind pg_router pg_router_checker #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_router_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .bundle_valid(bundle_valid),
    .interlock(interlock),
    .delay_only(delay_only),
    .slot_execute(slot_execute),
    .slot_load(slot_load),
    .slot_store(slot_store),
    .slot_register_write(slot_register_write),
    .slot_acc_read(slot_acc_read),
    .slot_acc_read_index(slot_acc_read_index),
    .slot_acc_write(slot_acc_write),
    .slot_acc_write_index(slot_acc_write_index),
    .static_capable(static_capable),
    .slot_forward_a(slot_forward_a),
    .slot_forward_b(slot_forward_b),
    .fmap_path(fmap_path),
    .unit_load_previous(unit_load_previous),
    .unit_select(unit_select),
    .unit_captured(unit_captured),
    .slot_capture(slot_capture),
    .done(done)
);
