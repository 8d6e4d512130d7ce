module pg_cover_router #(
    parameter NUM_UNITS = 6
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           hold,
    input logic                           delay_only,
    input logic                           split,
    input logic                           first,
    input logic                           later,
    input logic [          NUM_UNITS-1:0] captured,
    input logic [          NUM_UNITS-1:0] remaining,
    input logic                           path_wait,
    input logic                           reroute,
    input logic [NUM_UNITS*NUM_UNITS-1:0] unit_select,
    input logic                           control,
    input logic                           unrepairable
);

  wire split_start = first && (captured != '0);
  wire onto_unit0 = reroute && control && (unit_select[NUM_UNITS-1:1] != '0);

  // outcomes in reroute-and-split mode
  c_reroute :
  cover property (@(posedge clk) disable iff (!rst_n) reroute && !delay_only);
  c_reroute_unit0_control :
  cover property (@(posedge clk) disable iff (!rst_n) onto_unit0);
  c_split :
  cover property (@(posedge clk) disable iff (!rst_n) split_start && !delay_only);
  c_path_wait :
  cover property (@(posedge clk) disable iff (!rst_n) path_wait && !delay_only);
  c_unrepairable :
  cover property (@(posedge clk) disable iff (!rst_n) unrepairable && !delay_only);

  // outcomes in delay-only mode, which never reroutes
  c_split_delay_only :
  cover property (@(posedge clk) disable iff (!rst_n) split_start && delay_only);
  c_path_wait_delay_only :
  cover property (@(posedge clk) disable iff (!rst_n) path_wait && delay_only);
  c_unrepairable_delay_only :
  cover property (@(posedge clk) disable iff (!rst_n) unrepairable && delay_only);

  // longer splits and holds inside a split
  c_split_three_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) later && (remaining != '0));
  c_hold_in_split :
  cover property (@(posedge clk) disable iff (!rst_n) hold && split);

endmodule

bind pg_frontend pg_cover_router #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_cover_router (
    .clk         (clk),
    .rst_n       (rst_n),
    .hold        (hold),
    .delay_only  (router_delay_only),
    .split       (id_split),
    .first       (route_first),
    .later       (u_decode.u_router.later_go),
    .captured    (u_decode.u_router.slot_capture),
    .remaining   (u_decode.u_router.remaining),
    .path_wait   (route_wait),
    .reroute     (route_reroute),
    .unit_select (u_decode.u_router.unit_select),
    .control     (u_decode.id_ctrl_valid_reg),
    .unrepairable(id_fault)
);
