`include "pg_defs.vh"

module pg_operand_hazard #(
    parameter NUM_UNITS = 6
) (
    input  wire                               read_valid,
    input  wire [          `PG_REG_IDX_W-1:0] read_index,
    input  wire [              NUM_UNITS-1:0] rr_write,
    input  wire [              NUM_UNITS-1:0] rr_load,
    input  wire [              NUM_UNITS-1:0] rr_multiply,
    input  wire [              NUM_UNITS-1:0] rr_predicated,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] rr_index,
    input  wire [              NUM_UNITS-1:0] ex1_write,
    input  wire [              NUM_UNITS-1:0] ex1_load,
    input  wire [              NUM_UNITS-1:0] ex1_predicated,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] ex1_index,
    input  wire [              NUM_UNITS-1:0] ex2_write,
    input  wire [              NUM_UNITS-1:0] ex2_load,
    input  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] ex2_index,
    output wire [            2*NUM_UNITS-1:0] forward,
    output wire                               stall
);

  wire [NUM_UNITS-1:0] rr_match;
  wire [NUM_UNITS-1:0] ex1_match;
  wire [NUM_UNITS-1:0] ex2_match;

  genvar p;
  generate
    for (p = 0; p < NUM_UNITS; p = p + 1) begin : g_producer
      assign rr_match[p] = rr_write[p] && (rr_index[p*`PG_REG_IDX_W+:`PG_REG_IDX_W] == read_index);
      assign ex1_match[p] = ex1_write[p] &&
                            (ex1_index[p*`PG_REG_IDX_W+:`PG_REG_IDX_W] == read_index);
      assign ex2_match[p] = ex2_write[p] && ex2_load[p] &&
                            (ex2_index[p*`PG_REG_IDX_W+:`PG_REG_IDX_W] == read_index);
    end
  endgenerate

  // walk back from the youngest producer to the first one that always writes
  wire rr_sure = |(rr_match & ~rr_predicated);
  wire ex1_sure = |(ex1_match & ~ex1_predicated);
  wire reach_ex1 = !rr_sure;
  wire reach_ex2 = !rr_sure && !ex1_sure;

  wire [NUM_UNITS-1:0] result_path = rr_match & ~rr_load & ~rr_multiply;
  wire [NUM_UNITS-1:0] writeback_path = ({NUM_UNITS{reach_ex1}} & ex1_match & ~ex1_load) |
                                        ({NUM_UNITS{reach_ex2}} & ex2_match);

  assign forward = {NUM_UNITS * 2{read_valid}} & {writeback_path, result_path};
  // loads and multiplies one bundle ahead, and loads two ahead, are not on a path yet
  wire rr_late = |(rr_match & (rr_load | rr_multiply));
  wire ex1_late = reach_ex1 && |(ex1_match & ex1_load);

  assign stall = read_valid && (rr_late || ex1_late);

endmodule
