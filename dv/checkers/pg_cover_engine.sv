module pg_cover_engine #(
    parameter NUM_UNITS = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic       step,
    input logic       expand,
    input logic       found,
    input logic       stuck,
    input logic [2:0] found_to,
    input logic [2:0] start_node
);

  wire path_end = step && expand && found;

  c_path_to_nop :
  cover property (@(posedge clk) disable iff (!rst_n) path_end && (found_to != start_node));
  // a rotation back to the faulty unit, taken when the bundle has no NOP slot on the way
  c_rotation_to_start :
  cover property (@(posedge clk) disable iff (!rst_n) path_end && (found_to == start_node));
  c_unfixable :
  cover property (@(posedge clk) disable iff (!rst_n) step && expand && stuck);

endmodule

bind pg_engine_search pg_cover_engine #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_cover_engine (
    .clk       (clk),
    .rst_n     (rst_n),
    .step      (step_enable),
    .expand    (state_reg == STATE_EXPAND),
    .found     (found),
    .stuck     (stuck),
    .found_to  (found_to),
    .start_node(start_node_reg)
);
