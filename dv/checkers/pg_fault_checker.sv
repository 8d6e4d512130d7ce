`include "pg_defs.vh"

// Bound into every core. The use nets sit in the generate blocks of the core's execution
// stage and are reached from here by upward name resolution through the bind scope.
module pg_fault_checker #(
    parameter int NUM_UNITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic core_halted,
    input logic [NUM_UNITS*3-1:0] fmap_op,
    input logic [NUM_UNITS*2-1:0] fmap_mux,
    input logic [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    input logic [31:0] perf_reroutes,
    input logic [31:0] perf_fallback,
    input logic [31:0] perf_fallback_unmarked
);

  localparam int PathBits = NUM_UNITS * NUM_UNITS * 4;

  logic [NUM_UNITS-1:0] alu_valid;
  logic [NUM_UNITS-1:0] shift_valid;
  logic [NUM_UNITS-1:0] mac_valid;
  logic [NUM_UNITS-1:0] operand_a_used;
  logic [NUM_UNITS-1:0] operand_b_used;
  logic [PathBits-1:0] path_selected;
  logic map_empty;
  logic self_test;

  // use nets, in the fault-map layout
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit_use
    assign alu_valid[unit] = u_exec.g_unit[unit].u_unit.alu_valid;
    assign shift_valid[unit] = u_exec.g_unit[unit].u_unit.shift_valid;
    assign mac_valid[unit] = u_exec.g_unit[unit].u_unit.mac_valid;
    assign operand_a_used[unit] = u_exec.g_unit[unit].operand_a_used;
    assign operand_b_used[unit] = u_exec.g_unit[unit].operand_b_used;
    for (genvar operand = 0; operand < 2; operand++) begin : g_operand_use
      for (genvar producer = 0; producer < NUM_UNITS; producer++) begin : g_producer_use
        localparam int Bit = ((2 * unit + operand) * NUM_UNITS + producer) * 2;
        assign path_selected[Bit+`PG_PATH_RESULT] =
            u_exec.g_unit[unit].g_operand[operand].g_producer[producer].result_selected;
        assign path_selected[Bit+`PG_PATH_WRITEBACK] =
            u_exec.g_unit[unit].g_operand[operand].g_producer[producer].writeback_selected;
      end
    end
  end

  assign map_empty = ~|{fmap_op, fmap_mux, fmap_path};

  // self-test patterns drive every element on purpose, also one that an earlier run marked
  assign self_test = u_exec.test_mode;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no operation reaches an element marked faulty
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit_check
    a_alu_healthy :
    assert property (alu_valid[unit] && !self_test |-> !fmap_op[3*unit+`PG_OPERATOR_ALU])
    else $error("unit %0d uses its ALU, which the fault map marks faulty", unit);

    a_shift_healthy :
    assert property (shift_valid[unit] && !self_test |-> !fmap_op[3*unit+`PG_OPERATOR_SHIFT])
    else $error("unit %0d uses its shifter, which the fault map marks faulty", unit);

    a_mac_healthy :
    assert property (mac_valid[unit] && !self_test |-> !fmap_op[3*unit+`PG_OPERATOR_MAC])
    else $error("unit %0d uses its MAC, which the fault map marks faulty", unit);

    a_mux_a_healthy :
    assert property (operand_a_used[unit] && !self_test |-> !fmap_mux[2*unit+`PG_OPERAND_A])
    else $error("unit %0d takes operand A through a read-port mux marked faulty", unit);

    a_mux_b_healthy :
    assert property (operand_b_used[unit] && !self_test |-> !fmap_mux[2*unit+`PG_OPERAND_B])
    else $error("unit %0d takes operand B through a read-port mux marked faulty", unit);
  end

  for (genvar index = 0; index < PathBits; index++) begin : g_path_check
    a_path_healthy :
    assert property (path_selected[index] && !self_test |-> !fmap_path[index])
    else
      $error(
          "consumer %0d operand %0d has the %s path of producer %0d among its candidates, marked faulty",
          index / (4 * NUM_UNITS),
          (index / (2 * NUM_UNITS)) % 2,
          (index % 2) ? "write-back" : "result",
          (index / 2) % NUM_UNITS
      );
  end

  // the map changes only while the core is halted
  a_map_static :
  assert property (!$stable({fmap_op, fmap_mux, fmap_path}) |-> core_halted)
  else $error("fault map changed while the core was not halted");

  // an empty map adds no cycle and moves no operation
  a_empty_map_no_reroute :
  assert property (map_empty && $past(map_empty) |-> $stable(perf_reroutes))
  else $error("REROUTES counted with an empty fault map");

  a_empty_map_no_fallback :
  assert property (map_empty && $past(
      map_empty
  ) |-> $stable(
      {perf_fallback, perf_fallback_unmarked}
  ))
  else $error("FALLBACK_CYCLES counted with an empty fault map");

  a_unmarked_within_fallback :
  assert property (perf_fallback_unmarked <= perf_fallback)
  else $error("FALLBACK_UNMARKED above FALLBACK_CYCLES");

  // router outcomes seen in the runs
  c_reroute :
  cover property (perf_reroutes != $past(perf_reroutes));

  c_fallback :
  cover property (perf_fallback != $past(perf_fallback));

endmodule

bind pg_core pg_fault_checker #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_fault_checker (
    .clk(clk),
    .rst_n(rst_n),
    .core_halted(core_halted),
    .fmap_op(fmap_op),
    .fmap_mux(fmap_mux),
    .fmap_path(fmap_path),
    .perf_reroutes(perf_reroutes),
    .perf_fallback(perf_fallback),
    .perf_fallback_unmarked(perf_fallback_unmarked)
);
