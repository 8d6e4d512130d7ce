`include "pg_defs.vh"

module pg_scoreboard #(
    parameter NUM_UNITS = 6
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                hold,
    input  wire [               NUM_UNITS-1:0] issue_valid,
    input  wire [               NUM_UNITS-1:0] unit_write,
    input  wire [               NUM_UNITS-1:0] unit_load,
    input  wire [               NUM_UNITS-1:0] unit_multiply,
    input  wire [               NUM_UNITS-1:0] unit_predicated,
    input  wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] unit_index,
    input  wire [               NUM_UNITS-1:0] unit_pred_write,
    input  wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] unit_pred_index,
    input  wire [               NUM_UNITS-1:0] read_a_valid,
    input  wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] read_a_index,
    input  wire [               NUM_UNITS-1:0] read_b_valid,
    input  wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] read_b_index,
    input  wire [          `PG_PRED_IDX_W-1:0] ctrl_pred,
    input  wire [           `PG_REG_IDX_W-1:0] ctrl_ra,
    output wire [   NUM_UNITS*2*NUM_UNITS-1:0] slot_forward_a,
    output wire [   NUM_UNITS*2*NUM_UNITS-1:0] slot_forward_b,
    output wire [               NUM_UNITS-1:0] slot_stall_a,
    output wire [               NUM_UNITS-1:0] slot_stall_b,
    output wire [               NUM_UNITS-1:0] rr_load,
    output reg                                 pred_busy,
    output reg                                 register_busy,
    output wire                                pipeline_empty
);

  localparam NU = NUM_UNITS;
  localparam RW = `PG_REG_IDX_W;
  localparam PW = `PG_PRED_IDX_W;
  localparam FW = 2 * NU;

  // destination tags of the RR, EX1, EX2 and EX3 stages
  reg     [   NU-1:0] rr_write_reg;
  reg     [   NU-1:0] rr_load_reg;
  reg     [   NU-1:0] rr_multiply_reg;
  reg     [   NU-1:0] rr_predicated_reg;
  reg     [NU*RW-1:0] rr_index_reg;
  reg     [   NU-1:0] rr_pred_write_reg;
  reg     [NU*PW-1:0] rr_pred_index_reg;
  reg     [   NU-1:0] ex1_valid_reg;
  reg     [   NU-1:0] ex1_write_reg;
  reg     [   NU-1:0] ex1_load_reg;
  reg     [   NU-1:0] ex1_predicated_reg;
  reg     [NU*RW-1:0] ex1_index_reg;
  reg     [   NU-1:0] ex1_pred_write_reg;
  reg     [NU*PW-1:0] ex1_pred_index_reg;
  reg     [   NU-1:0] ex2_valid_reg;
  reg     [   NU-1:0] ex2_write_reg;
  reg     [   NU-1:0] ex2_load_reg;
  reg     [NU*RW-1:0] ex2_index_reg;
  reg     [   NU-1:0] ex3_valid_reg;
  reg     [   NU-1:0] ex3_write_reg;
  reg     [NU*RW-1:0] ex3_index_reg;

  // older writes of the control operation's predicate and register
  integer             p;

  always @* begin
    pred_busy = 1'b0;
    register_busy = 1'b0;
    for (p = 0; p < NU; p = p + 1) begin
      if (rr_pred_write_reg[p] && (rr_pred_index_reg[p*PW+:PW] == ctrl_pred)) begin
        pred_busy = 1'b1;
      end
      if (ex1_pred_write_reg[p] && (ex1_pred_index_reg[p*PW+:PW] == ctrl_pred)) begin
        pred_busy = 1'b1;
      end
      if ((rr_write_reg[p] && (rr_index_reg[p*RW+:RW] == ctrl_ra)) ||
          (ex1_write_reg[p] && (ex1_index_reg[p*RW+:RW] == ctrl_ra)) ||
          (ex2_write_reg[p] && (ex2_index_reg[p*RW+:RW] == ctrl_ra)) ||
          (ex3_write_reg[p] && (ex3_index_reg[p*RW+:RW] == ctrl_ra))) begin
        register_busy = 1'b1;
      end
    end
    if (ctrl_pred == {PW{1'b0}}) begin
      pred_busy = 1'b0;
    end
  end

  // operand hazards per slot
  genvar s;
  generate
    for (s = 0; s < NU; s = s + 1) begin : g_hazard
      pg_operand_hazard #(
          .NUM_UNITS(NU)
      ) u_hazard_a (
          .read_valid    (read_a_valid[s]),
          .read_index    (read_a_index[s*RW+:RW]),
          .rr_write      (rr_write_reg),
          .rr_load       (rr_load_reg),
          .rr_multiply   (rr_multiply_reg),
          .rr_predicated (rr_predicated_reg),
          .rr_index      (rr_index_reg),
          .ex1_write     (ex1_write_reg),
          .ex1_load      (ex1_load_reg),
          .ex1_predicated(ex1_predicated_reg),
          .ex1_index     (ex1_index_reg),
          .ex2_write     (ex2_write_reg),
          .ex2_load      (ex2_load_reg),
          .ex2_index     (ex2_index_reg),
          .forward       (slot_forward_a[s*FW+:FW]),
          .stall         (slot_stall_a[s])
      );

      pg_operand_hazard #(
          .NUM_UNITS(NU)
      ) u_hazard_b (
          .read_valid    (read_b_valid[s]),
          .read_index    (read_b_index[s*RW+:RW]),
          .rr_write      (rr_write_reg),
          .rr_load       (rr_load_reg),
          .rr_multiply   (rr_multiply_reg),
          .rr_predicated (rr_predicated_reg),
          .rr_index      (rr_index_reg),
          .ex1_write     (ex1_write_reg),
          .ex1_load      (ex1_load_reg),
          .ex1_predicated(ex1_predicated_reg),
          .ex1_index     (ex1_index_reg),
          .ex2_write     (ex2_write_reg),
          .ex2_load      (ex2_load_reg),
          .ex2_index     (ex2_index_reg),
          .forward       (slot_forward_b[s*FW+:FW]),
          .stall         (slot_stall_b[s])
      );
    end
  endgenerate

  // in-flight destinations
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_write_reg       <= {NU{1'b0}};
      rr_pred_write_reg  <= {NU{1'b0}};
      ex1_valid_reg      <= {NU{1'b0}};
      ex1_write_reg      <= {NU{1'b0}};
      ex1_pred_write_reg <= {NU{1'b0}};
      ex2_valid_reg      <= {NU{1'b0}};
      ex2_write_reg      <= {NU{1'b0}};
      ex3_valid_reg      <= {NU{1'b0}};
      ex3_write_reg      <= {NU{1'b0}};
    end else if (!hold) begin
      rr_write_reg       <= unit_write;
      rr_pred_write_reg  <= unit_pred_write;
      ex1_valid_reg      <= issue_valid;
      ex1_write_reg      <= rr_write_reg;
      ex1_pred_write_reg <= rr_pred_write_reg;
      ex2_valid_reg      <= ex1_valid_reg;
      ex2_write_reg      <= ex1_write_reg;
      ex3_valid_reg      <= ex2_valid_reg;
      ex3_write_reg      <= ex2_write_reg & ex2_load_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_load_reg  <= {NU{1'b0}};
      ex1_load_reg <= {NU{1'b0}};
      ex2_load_reg <= {NU{1'b0}};
    end else if (!hold) begin
      rr_load_reg  <= unit_load;
      ex1_load_reg <= rr_load_reg;
      ex2_load_reg <= ex1_load_reg;
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      rr_multiply_reg    <= unit_multiply;
      rr_predicated_reg  <= unit_predicated;
      rr_index_reg       <= unit_index;
      rr_pred_index_reg  <= unit_pred_index;
      ex1_predicated_reg <= rr_predicated_reg;
      ex1_index_reg      <= rr_index_reg;
      ex1_pred_index_reg <= rr_pred_index_reg;
      ex2_index_reg      <= ex1_index_reg;
      ex3_index_reg      <= ex2_index_reg;
    end
  end

  assign rr_load = rr_load_reg;
  assign pipeline_empty = !(|{issue_valid, ex1_valid_reg, ex2_valid_reg, ex3_valid_reg});

endmodule
