`include "pg_defs.vh"

// One bit of a stuck-at fault. Forces take constant bit selects, so every bit has its own
// statement, and releasing a bit that was never forced does nothing.
`define PG_PLANT_BIT(NET, MASK, VALUE, B) \
    if (MASK[B]) begin \
      if (VALUE[B]) force NET[B] = 1'b1; \
      else force NET[B] = 1'b0; \
    end else begin \
      release NET[B]; \
    end

`define PG_PLANT_8(NET, MASK, VALUE, B) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 0) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 1) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 2) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 3) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 4) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 5) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 6) \
    `PG_PLANT_BIT(NET, MASK, VALUE, B + 7)

`define PG_PLANT_32(NET, MASK, VALUE) \
    `PG_PLANT_8(NET, MASK, VALUE, 0) \
    `PG_PLANT_8(NET, MASK, VALUE, 8) \
    `PG_PLANT_8(NET, MASK, VALUE, 16) \
    `PG_PLANT_8(NET, MASK, VALUE, 24)

`define PG_PLANT_40(NET, MASK, VALUE) \
    `PG_PLANT_32(NET, MASK, VALUE) \
    `PG_PLANT_8(NET, MASK, VALUE, 32)

module pg_fault_plant #(
    parameter int NUM_CORES = 4,
    parameter int NUM_UNITS = 6
);

  // operator nets of a unit
  localparam int NET_ALU = 0;
  localparam int NET_SHIFT = 1;
  localparam int NET_MAC_PRODUCT = 2;
  localparam int NET_MAC_ACCUMULATE = 3;

  // MAC faults: which of the two MAC nets carry the stuck bits
  localparam int MAC_PRODUCT = 1;
  localparam int MAC_ACCUMULATE = 2;
  localparam int MAC_BOTH = 3;

  // stuck bits: a set mask bit holds the net bit at the value bit
  bit [39:0] operator_mask[NUM_CORES][NUM_UNITS][4];
  bit [39:0] operator_value[NUM_CORES][NUM_UNITS][4];
  bit [31:0] mux_mask[NUM_CORES][NUM_UNITS][2];
  bit [31:0] mux_value[NUM_CORES][NUM_UNITS][2];
  bit [31:0] path_mask[NUM_CORES][NUM_UNITS][2][NUM_UNITS][2];
  bit [31:0] path_value[NUM_CORES][NUM_UNITS][2][NUM_UNITS][2];
  int unsigned revision = 0;
  int unsigned active = 0;

  function automatic void clear();
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        for (int net = 0; net < 4; net++) begin
          operator_mask[core][unit][net]  = '0;
          operator_value[core][unit][net] = '0;
        end
        for (int operand = 0; operand < 2; operand++) begin
          mux_mask[core][unit][operand]  = '0;
          mux_value[core][unit][operand] = '0;
          for (int producer = 0; producer < NUM_UNITS; producer++) begin
            for (int path = 0; path < 2; path++) begin
              path_mask[core][unit][operand][producer][path]  = '0;
              path_value[core][unit][operand][producer][path] = '0;
            end
          end
        end
      end
    end
    active = 0;
    revision++;
  endfunction

  function automatic bit [39:0] merge(bit [39:0] old_value, bit [39:0] mask, bit [39:0] value);
    return (old_value & ~mask) | (value & mask);
  endfunction

  function automatic bit in_range(int core, int unit);
    return core >= 0 && core < NUM_CORES && unit >= 0 && unit < NUM_UNITS;
  endfunction

  // operator output of a unit; a MAC fault goes onto the product, the accumulate result or both
  function automatic void stuck_operator(int core, int unit, int operator_index, bit [39:0] mask,
                                         bit [39:0] value, int mac_nets = MAC_BOTH);
    if (!in_range(core, unit) || operator_index < 0 || operator_index > 2)
      $fatal(1, "fault plant: no operator %0d on core %0d unit %0d", operator_index, core, unit);
    case (operator_index)
      `PG_OPERATOR_ALU: begin
        operator_mask[core][unit][NET_ALU] |= {8'h0, mask[31:0]};
        operator_value[core][unit][NET_ALU] =
            merge(operator_value[core][unit][NET_ALU], {8'h0, mask[31:0]}, {8'h0, value[31:0]});
      end
      `PG_OPERATOR_SHIFT: begin
        operator_mask[core][unit][NET_SHIFT] |= {8'h0, mask[31:0]};
        operator_value[core][unit][NET_SHIFT] =
            merge(operator_value[core][unit][NET_SHIFT], {8'h0, mask[31:0]}, {8'h0, value[31:0]});
      end
      default: begin
        if (mac_nets & MAC_PRODUCT) begin
          operator_mask[core][unit][NET_MAC_PRODUCT] |= {8'h0, mask[31:0]};
          operator_value[core][unit][NET_MAC_PRODUCT] = merge(
              operator_value[core][unit][NET_MAC_PRODUCT], {8'h0, mask[31:0]}, {8'h0, value[31:0]});
        end
        if (mac_nets & MAC_ACCUMULATE) begin
          operator_mask[core][unit][NET_MAC_ACCUMULATE] |= mask;
          operator_value[core][unit][NET_MAC_ACCUMULATE] =
              merge(operator_value[core][unit][NET_MAC_ACCUMULATE], mask, value);
        end
      end
    endcase
    active++;
    revision++;
  endfunction

  function automatic void stuck_mux(int core, int unit, int operand, bit [31:0] mask,
                                    bit [31:0] value);
`ifdef PG_PLANT_OPERATORS_ONLY
    $fatal(1, "fault plant: this build forces operator outputs only, no mux %0d on core %0d unit %0d",
           operand, core, unit);
`endif
    if (!in_range(core, unit) || operand < 0 || operand > 1)
      $fatal(1, "fault plant: no mux %0d on core %0d unit %0d", operand, core, unit);
    mux_mask[core][unit][operand] |= mask;
    mux_value[core][unit][operand] = 32'(merge(mux_value[core][unit][operand], mask, value));
    active++;
    revision++;
  endfunction

  function automatic void stuck_path(int core, int consumer, int operand, int producer, int path,
                                     bit [31:0] mask, bit [31:0] value);
    bit valid;
`ifdef PG_PLANT_OPERATORS_ONLY
    $fatal(1, "fault plant: this build forces operator outputs only, no path %0d from unit %0d into unit %0d",
           path, producer, consumer);
`endif
    valid = in_range(core, consumer) && in_range(core, producer);
    valid &= operand >= 0 && operand <= 1 && path >= 0 && path <= 1;
    if (!valid)
      $fatal(1, "fault plant: no path %0d from unit %0d into unit %0d", path, producer, consumer);
    path_mask[core][consumer][operand][producer][path] |= mask;
    path_value[core][consumer][operand][producer][path] =
        32'(merge(path_value[core][consumer][operand][producer][path], mask, value));
    active++;
    revision++;
  endfunction

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit

      // operators
      always @(revision) begin
        `PG_PLANT_32(tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].u_unit.alu_result,
                     operator_mask[core][unit][NET_ALU], operator_value[core][unit][NET_ALU])
        `PG_PLANT_32(tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].u_unit.shift_result,
                     operator_mask[core][unit][NET_SHIFT], operator_value[core][unit][NET_SHIFT])
        `PG_PLANT_32(tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].u_unit.mac_product,
                     operator_mask[core][unit][NET_MAC_PRODUCT],
                     operator_value[core][unit][NET_MAC_PRODUCT])
        `PG_PLANT_40(tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].u_unit.mac_accumulate,
                     operator_mask[core][unit][NET_MAC_ACCUMULATE],
                     operator_value[core][unit][NET_MAC_ACCUMULATE])
      end

      // Each forced bit adds to the verilation time, and the mux and path forces kept the larger
      // coverage builds from verilating in the CI time. Those builds define
      // PG_PLANT_OPERATORS_ONLY, and the functions above stop a run that asks for a mux or path.
`ifndef PG_PLANT_OPERATORS_ONLY
      // read-port muxes
      always @(revision) begin
        `PG_PLANT_32(tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].operand_a_mux,
                     mux_mask[core][unit][`PG_OPERAND_A], mux_value[core][unit][`PG_OPERAND_A])
        `PG_PLANT_32(tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].operand_b_mux,
                     mux_mask[core][unit][`PG_OPERAND_B], mux_value[core][unit][`PG_OPERAND_B])
      end

      // forwarding paths into this unit
      for (genvar operand = 0; operand < 2; operand++) begin : g_operand
        for (genvar producer = 0; producer < NUM_UNITS; producer++) begin : g_producer
          always @(revision) begin
            `PG_PLANT_32(
                tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].g_operand[operand].g_producer[producer].result_path,
                path_mask[core][unit][operand][producer][`PG_PATH_RESULT],
                path_value[core][unit][operand][producer][`PG_PATH_RESULT])
            `PG_PLANT_32(
                tb_top.dut.g_core[core].u_core.u_exec.g_unit[unit].g_operand[operand].g_producer[producer].writeback_path,
                path_mask[core][unit][operand][producer][`PG_PATH_WRITEBACK],
                path_value[core][unit][operand][producer][`PG_PATH_WRITEBACK])
          end
        end
      end
`endif
    end
  end

endmodule

`undef PG_PLANT_40
`undef PG_PLANT_32
`undef PG_PLANT_8
`undef PG_PLANT_BIT
