`include "pg_defs.vh"

module pg_router #(
    parameter NUM_UNITS = 6
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               advance,
    input  wire                               bundle_valid,
    input  wire                               interlock,
    input  wire                               delay_only,
    input  wire [              NUM_UNITS-1:0] slot_execute,
    input  wire [              NUM_UNITS-1:0] slot_idle,
    input  wire [              NUM_UNITS-1:0] slot_load,
    input  wire [              NUM_UNITS-1:0] slot_store,
    input  wire [              NUM_UNITS-1:0] slot_register_write,
    input  wire [              NUM_UNITS-1:0] slot_acc_read,
    input  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] slot_acc_read_index,
    input  wire [              NUM_UNITS-1:0] slot_acc_write,
    input  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] slot_acc_write_index,
    input  wire [    NUM_UNITS*NUM_UNITS-1:0] static_capable,
    input  wire [  NUM_UNITS*2*NUM_UNITS-1:0] slot_forward_a,
    input  wire [  NUM_UNITS*2*NUM_UNITS-1:0] slot_forward_b,
    input  wire [  4*NUM_UNITS*NUM_UNITS-1:0] fmap_path,
    input  wire [              NUM_UNITS-1:0] unit_load_previous,
    output wire [    NUM_UNITS*NUM_UNITS-1:0] unit_select,
    output wire [              NUM_UNITS-1:0] unit_captured,
    output wire [              NUM_UNITS-1:0] slot_capture,
    output wire [              NUM_UNITS-1:0] slot_pending,
    output wire                               split,
    output wire                               first,
    output wire                               done,
    output wire                               path_wait,
    output wire                               reroute,
    output wire [    NUM_UNITS*NUM_UNITS-1:0] unit_capable
);

  localparam NU = NUM_UNITS;
  localparam FW = 2 * NU;
  localparam AW = `PG_ACC_IDX_W;

  // slots still to issue after the first issue cycle
  reg     [   NU-1:0] pending_reg;
  wire                split_active = |pending_reg;

  // forwarding paths of every candidate into every unit
  reg     [NU*NU-1:0] path_ok;
  reg     [NU*NU-1:0] port_ok;
  integer             slot;
  integer             unit;
  integer             operand;
  integer             producer;
  integer             path;

  always @* begin
    for (slot = 0; slot < NU; slot = slot + 1) begin
      for (unit = 0; unit < NU; unit = unit + 1) begin
        path_ok[slot*NU+unit] = 1'b1;
        for (operand = 0; operand < 2; operand = operand + 1) begin
          for (producer = 0; producer < NU; producer = producer + 1) begin
            for (path = 0; path < 2; path = path + 1) begin
              if (((operand == 0) ? slot_forward_a[slot*FW+path*NU+producer] : slot_forward_b[slot*FW+path*NU+producer]) &&
                  fmap_path[((2*unit+operand)*NU+producer)*2+path]) begin
                path_ok[slot*NU+unit] = 1'b0;
              end
            end
          end
        end
        port_ok[slot*NU+unit] = !(unit_load_previous[unit] && slot_register_write[slot]);
      end
    end
  end

  wire    [NU*NU-1:0] capable = static_capable & path_ok & port_ok;

  // own unit of each slot
  reg     [   NU-1:0] own_static;
  reg     [   NU-1:0] own_capable;
  integer             own;

  always @* begin
    for (own = 0; own < NU; own = own + 1) begin
      own_static[own]  = static_capable[own*NU+own];
      own_capable[own] = capable[own*NU+own];
    end
  end

  wire    [NU-1:0] faulted = slot_execute & ~own_capable;
  wire    [NU-1:0] faulted_first = faulted & ~(faulted - 1'b1);
  wire    [NU-1:0] idle = slot_idle & ~slot_execute;

  // reroute target, the lowest idle unit that can run the lowest faulted slot
  reg     [NU-1:0] target_candidates;
  integer          faulted_slot;

  always @* begin
    target_candidates = {NU{1'b0}};
    for (faulted_slot = 0; faulted_slot < NU; faulted_slot = faulted_slot + 1) begin
      if (faulted_first[faulted_slot]) begin
        target_candidates = capable[faulted_slot*NU+:NU] & idle;
      end
    end
  end

  wire [NU-1:0] target = target_candidates & ~(target_candidates - 1'b1);
  // a store is never moved past another store of its bundle
  wire store_pair = (|(faulted_first & slot_store)) && (|(slot_store & ~faulted_first));
  wire can_reroute = !delay_only && (|target) && !store_pair;
  wire [NU-1:0] moved = can_reroute ? faulted_first : {NU{1'b0}};

  // an operation that could stay but for a faulty path waits rather than splits
  wire [NU-1:0] path_blocked = slot_execute & own_static & ~own_capable & ~moved;
  wire wait_raw = |path_blocked;

  // bundle order of the operations kept back
  wire [NU-1:0] left = faulted & ~moved;
  reg [NU-1:0] forced;
  reg load_left;
  reg store_below;
  integer order_slot;
  integer reader;

  always @* begin
    forced = {NU{1'b0}};
    load_left = |(left & slot_load);
    store_below = 1'b0;
    for (order_slot = 0; order_slot < NU; order_slot = order_slot + 1) begin
      if (slot_store[order_slot] && (load_left || store_below)) begin
        forced[order_slot] = 1'b1;
      end
      if (left[order_slot] && slot_store[order_slot]) begin
        store_below = 1'b1;
      end
      for (reader = 0; reader < NU; reader = reader + 1) begin
        if ((reader != order_slot) && left[reader] && slot_acc_read[reader] && slot_acc_write[order_slot] &&
            (slot_acc_read_index[reader*AW+:AW] == slot_acc_write_index[order_slot*AW+:AW])) begin
          forced[order_slot] = 1'b1;
        end
      end
    end
  end

  wire    [   NU-1:0] delayed = (left | forced) & slot_execute;
  wire    [   NU-1:0] moved_kept = moved & ~forced;

  reg     [NU*NU-1:0] first_select;
  integer             select_unit;
  integer             select_slot;

  always @* begin
    for (select_unit = 0; select_unit < NU; select_unit = select_unit + 1) begin
      for (select_slot = 0; select_slot < NU; select_slot = select_slot + 1) begin
        first_select[select_unit*NU+select_slot] = ((select_unit == select_slot) && slot_execute[select_slot] && !delayed[select_slot] && !moved_kept[select_slot]) ||
                               (moved_kept[select_slot] && target[select_unit]);
      end
    end
  end

  // later issue cycles, operations that keep no order first, then stores and accumulator writes
  wire [NU-1:0] late = slot_store | slot_acc_write;
  reg [NU*NU-1:0] later_select;
  reg [NU-1:0] later_issued;
  reg [NU-1:0] taken;
  reg [NU-1:0] store_units;
  reg [NU-1:0] free;
  reg allowed;
  reg found;
  integer position;
  integer older;
  integer pick;
  integer later_slot;

  always @* begin
    later_select = {NU * NU{1'b0}};
    later_issued = {NU{1'b0}};
    taken = {NU{1'b0}};
    store_units = {NU{1'b0}};
    allowed = 1'b0;
    free = {NU{1'b0}};
    found = 1'b0;
    later_slot = 0;
    for (position = 0; position < 2 * NU; position = position + 1) begin
      later_slot = position % NU;
      if (pending_reg[later_slot] && (late[later_slot] == (position >= NU))) begin
        allowed = 1'b1;
        for (older = 0; older < NU; older = older + 1) begin
          if (pending_reg[older] && !later_issued[older]) begin
            if (slot_store[later_slot] && (slot_load[older] || (slot_store[older] && (older < later_slot)))) begin
              allowed = 1'b0;
            end
            if (slot_acc_write[later_slot] && (older != later_slot) && slot_acc_read[older] &&
                (slot_acc_read_index[older*AW+:AW] == slot_acc_write_index[later_slot*AW+:AW])) begin
              allowed = 1'b0;
            end
          end
        end
        // stores of one cycle go to units in slot order
        free = static_capable[later_slot*NU+:NU] & port_ok[later_slot*NU+:NU] & ~taken &
            ~(slot_store[later_slot] ? store_units : {NU{1'b0}});
        found = 1'b0;
        for (pick = 0; pick < NU; pick = pick + 1) begin
          if (allowed && free[pick] && !found) begin
            found = 1'b1;
            taken[pick] = 1'b1;
            later_issued[later_slot] = 1'b1;
            later_select[pick*NU+later_slot] = 1'b1;
            if (slot_store[later_slot]) begin
              store_units = store_units | ((2 << pick) - 1);
            end
          end
        end
      end
    end
  end

  // decision of this cycle
  wire evaluate = advance && bundle_valid && !interlock && !split_active;
  wire first_go = evaluate && !wait_raw;
  wire later_go = advance && split_active;
  wire [NU-1:0] remaining = pending_reg & ~later_issued;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NU{1'b0}};
    end else if (first_go) begin
      pending_reg <= delayed;
    end else if (later_go) begin
      pending_reg <= remaining;
    end
  end

  reg [NU-1:0] captured;
  integer lane;

  always @* begin
    for (lane = 0; lane < NU; lane = lane + 1) begin
      captured[lane] = |later_select[lane*NU+:NU];
    end
  end

  assign unit_select = first_go ? first_select : later_go ? later_select : {NU * NU{1'b0}};
  assign unit_captured = later_go ? captured : {NU{1'b0}};
  assign slot_capture = first_go ? delayed : {NU{1'b0}};
  assign slot_pending = pending_reg;
  assign split = split_active;
  assign first = first_go;
  assign done = (first_go && !(|delayed)) || (later_go && !(|remaining));
  assign path_wait = evaluate && wait_raw;
  assign reroute = first_go && (|moved_kept);
  assign unit_capable = capable;

endmodule
