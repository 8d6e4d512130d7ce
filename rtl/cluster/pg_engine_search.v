`include "pg_defs.vh"

module pg_engine_search #(
    parameter NUM_UNITS = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                           step_enable,
    input wire                           start,
    input wire [NUM_UNITS*NUM_UNITS-1:0] cap_stay,
    input wire [NUM_UNITS*NUM_UNITS-1:0] cap_move,
    input wire [          NUM_UNITS-1:0] slot_nop,
    input wire [          NUM_UNITS-1:0] slot_store,
    input wire [          NUM_UNITS-1:0] unit_node,

    output wire                   busy,
    output wire                   done,
    output wire                   failed,
    output wire [3*NUM_UNITS-1:0] placement
);

  localparam NU = NUM_UNITS;
  localparam IW = 3;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_ROUND = 2'd1;
  localparam [1:0] STATE_EXPAND = 2'd2;

  reg [1:0] state_reg;
  reg done_reg;
  reg failed_reg;
  reg [NU*IW-1:0] placement_reg;
  reg [IW-1:0] start_node_reg;
  reg [NU-1:0] frontier_reg;
  reg [NU-1:0] visited_reg;
  reg [NU*IW-1:0] parent_reg;
  reg [NU*NU-1:0] path_reg;
  reg [NU*NU-1:0] edge_reg;

  // identity placement
  wire [NU*IW-1:0] identity;
  integer u;
  integer v;

  genvar g;
  generate
    for (g = 0; g < NU; g = g + 1) begin : g_identity
      assign identity[g*IW+:IW] = g;
    end
  endgenerate

  // operation now on each unit
  reg [NU-1:0] faulted;
  reg [NU-1:0] nop_at;
  reg [NU-1:0] store_at;
  reg [NU*NU-1:0] stay_at;
  reg [NU*NU-1:0] move_at;
  reg [IW-1:0] operation;

  always @* begin
    nop_at = {NU{1'b0}};
    store_at = {NU{1'b0}};
    stay_at = {NU * NU{1'b0}};
    move_at = {NU * NU{1'b0}};
    operation = {IW{1'b0}};
    for (u = 0; u < NU; u = u + 1) begin
      operation = placement_reg[u*IW+:IW];
      for (v = 0; v < NU; v = v + 1) begin
        if (operation == v[IW-1:0]) begin
          nop_at[u] = slot_nop[v];
          store_at[u] = slot_store[v];
          stay_at[u*NU+:NU] = cap_stay[v*NU+:NU];
          move_at[u*NU+:NU] = cap_move[v*NU+:NU];
        end
      end
    end
    for (u = 0; u < NU; u = u + 1) begin
      faulted[u] = unit_node[u] && !stay_at[u*NU+u];
    end
  end

  // round start: lowest faulted unit and the rebinding graph
  reg [IW-1:0] start_node;
  reg [NU*NU-1:0] edge_next;

  always @* begin
    start_node = {IW{1'b0}};
    for (u = NU - 1; u >= 0; u = u - 1) begin
      if (faulted[u]) begin
        start_node = u[IW-1:0];
      end
    end
    for (u = 0; u < NU; u = u + 1) begin
      for (v = 0; v < NU; v = v + 1) begin
        edge_next[u*NU+v] = (u != v) && unit_node[u] && unit_node[v] && !nop_at[u] &&
                            move_at[u*NU+v] && !(store_at[u] && store_at[v]);
      end
    end
  end

  // one frontier step
  reg [NU-1:0] sink;
  reg found;
  reg [IW-1:0] found_from;
  reg [IW-1:0] found_to;
  reg [NU-1:0] reached;
  reg [NU*IW-1:0] parent_next;
  reg [NU*NU-1:0] path_next;
  reg [NU-1:0] on_path;
  reg [NU*IW-1:0] shifted;
  reg [IW-1:0] source;
  integer x;

  always @* begin
    found = 1'b0;
    found_from = {IW{1'b0}};
    found_to = {IW{1'b0}};
    reached = {NU{1'b0}};
    parent_next = parent_reg;
    path_next = path_reg;
    for (v = 0; v < NU; v = v + 1) begin
      sink[v] = (unit_node[v] && nop_at[v]) || (start_node_reg == v[IW-1:0]);
    end

    for (u = NU - 1; u >= 0; u = u - 1) begin
      for (v = NU - 1; v >= 0; v = v - 1) begin
        if (frontier_reg[u] && edge_reg[u*NU+v] && sink[v]) begin
          found = 1'b1;
          found_from = u[IW-1:0];
          found_to = v[IW-1:0];
        end
      end
    end

    for (v = 0; v < NU; v = v + 1) begin
      for (u = NU - 1; u >= 0; u = u - 1) begin
        if (frontier_reg[u] && edge_reg[u*NU+v] && !visited_reg[v]) begin
          reached[v] = 1'b1;
          parent_next[v*IW+:IW] = u[IW-1:0];
        end
      end
    end
    for (v = 0; v < NU; v = v + 1) begin
      for (u = 0; u < NU; u = u + 1) begin
        if (reached[v] && (parent_next[v*IW+:IW] == u[IW-1:0])) begin
          path_next[v*NU+:NU] = path_reg[u*NU+:NU];
          path_next[v*NU+v]   = 1'b1;
        end
      end
    end

    // every operation on the path moves one step along it
    on_path = {NU{1'b0}};
    for (u = 0; u < NU; u = u + 1) begin
      if (found_from == u[IW-1:0]) begin
        on_path = path_reg[u*NU+:NU];
      end
    end
    shifted = placement_reg;
    source  = {IW{1'b0}};
    for (x = 0; x < NU; x = x + 1) begin
      if (found_to == x[IW-1:0]) begin
        source = found_from;
      end else if (start_node_reg == x[IW-1:0]) begin
        source = found_to;
      end else begin
        source = parent_reg[x*IW+:IW];
      end
      if (on_path[x] || (found_to == x[IW-1:0])) begin
        for (u = 0; u < NU; u = u + 1) begin
          if (source == u[IW-1:0]) begin
            shifted[x*IW+:IW] = placement_reg[u*IW+:IW];
          end
        end
      end
    end
  end

  // control
  wire round_clean = (faulted == {NU{1'b0}});
  wire stuck = !found && (reached == {NU{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= STATE_IDLE;
      done_reg   <= 1'b0;
      failed_reg <= 1'b0;
    end else begin
      if (step_enable) begin
        case (state_reg)
          STATE_IDLE: begin
            if (start) begin
              state_reg <= STATE_ROUND;
              done_reg  <= 1'b0;
            end
          end
          STATE_ROUND: begin
            if (round_clean) begin
              state_reg  <= STATE_IDLE;
              done_reg   <= 1'b1;
              failed_reg <= 1'b0;
            end else begin
              state_reg <= STATE_EXPAND;
            end
          end
          STATE_EXPAND: begin
            if (found) begin
              state_reg <= STATE_ROUND;
            end else if (stuck) begin
              state_reg  <= STATE_IDLE;
              done_reg   <= 1'b1;
              failed_reg <= 1'b1;
            end
          end
          default: state_reg <= STATE_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (step_enable) begin
      if ((state_reg == STATE_IDLE) && start) begin
        placement_reg <= identity;
      end else if ((state_reg == STATE_ROUND) && !round_clean) begin
        start_node_reg <= start_node;
        edge_reg <= edge_next;
        frontier_reg <= {{(NU - 1) {1'b0}}, 1'b1} << start_node;
        visited_reg <= {{(NU - 1) {1'b0}}, 1'b1} << start_node;
        for (u = 0; u < NU; u = u + 1) begin
          path_reg[u*NU+:NU] <= {{(NU - 1) {1'b0}}, 1'b1} << start_node;
        end
      end else if (state_reg == STATE_EXPAND) begin
        if (found) begin
          placement_reg <= shifted;
        end else if (stuck) begin
          placement_reg <= identity;
        end else begin
          frontier_reg <= reached;
          visited_reg <= visited_reg | reached;
          parent_reg <= parent_next;
          path_reg <= path_next;
        end
      end
    end
  end

  assign busy = (state_reg != STATE_IDLE);
  assign done = done_reg;
  assign failed = failed_reg;
  assign placement = placement_reg;

endmodule
