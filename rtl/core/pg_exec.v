`include "pg_defs.vh"

module pg_exec #(
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input wire clk,
    input wire rst_n,
    input wire hold,
    input wire [NUM_UNITS-1:0] issue_valid,
    input wire [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input wire [NUM_UNITS*32-1:0] issue_imm,
    input wire [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    input wire [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    input wire [NUM_UNITS-1:0] issue_use_a,
    input wire [NUM_UNITS-1:0] issue_use_b,
    input wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    input wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    output wire [`PG_NUM_PREDS-1:0] pred_state,
    input wire [`PG_REG_IDX_W-1:0] ctrl_read_addr,
    output wire [31:0] ctrl_read_data,
    output wire [1:0] mem_valid,
    output wire [2*3-1:0] mem_op,
    output wire [2*32-1:0] mem_base,
    output wire [2*32-1:0] mem_offset,
    output wire [2*32-1:0] mem_store_data,
    output wire [2*`PG_REG_IDX_W-1:0] mem_rd,
    input wire [1:0] load_valid,
    input wire [2*`PG_REG_IDX_W-1:0] load_rd,
    input wire [2*32-1:0] load_data,
    output wire [NUM_UNITS-1:0] rf_write_enable,
    output wire [NUM_UNITS*`PG_REG_IDX_W-1:0] rf_write_addr,
    output wire [NUM_UNITS*32-1:0] rf_write_data,
    output wire [NUM_UNITS-1:0] rf_write_load,
    output wire [NUM_UNITS-1:0] pred_write_enable,
    output wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] pred_write_index,
    output wire [NUM_UNITS-1:0] pred_write_value,
    output wire [NUM_UNITS-1:0] acc_write_enable,
    output wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] acc_write_index,
    output wire [NUM_UNITS*`PG_ACC_W-1:0] acc_write_value
);

  localparam LSU_BASE = NUM_UNITS - 2;
  localparam FORWARD_W = 2 * NUM_UNITS;

  // register read in rr
  wire [NUM_UNITS*32-1:0] read_a_data;
  wire [NUM_UNITS*32-1:0] read_b_data;

  pg_regfile #(
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS (NUM_REGS)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .read_a_addr(issue_read_a),
      .read_a_data(read_a_data),
      .read_b_addr(issue_read_b),
      .read_b_data(read_b_data),
      .ctrl_read_addr(ctrl_read_addr),
      .ctrl_read_data(ctrl_read_data),
      .write_enable(rf_write_enable),
      .write_addr(rf_write_addr),
      .write_data(rf_write_data),
      .write_load(rf_write_load)
  );

  // operands that are not read never take a forwarding path
  wire [NUM_UNITS*FORWARD_W-1:0] use_a_mask;
  wire [NUM_UNITS*FORWARD_W-1:0] use_b_mask;

  genvar u;
  genvar k;
  genvar p;
  generate
    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_use
      assign use_a_mask[u*FORWARD_W+:FORWARD_W] = {FORWARD_W{issue_use_a[u]}};
      assign use_b_mask[u*FORWARD_W+:FORWARD_W] = {FORWARD_W{issue_use_b[u]}};
    end
  endgenerate

  // rr to ex1 stage registers
  reg [NUM_UNITS-1:0] ex1_valid_reg;
  reg [NUM_UNITS*`PG_SLOT_W-1:0] ex1_slot_reg;
  reg [NUM_UNITS*FORWARD_W-1:0] ex1_forward_a_reg;
  reg [NUM_UNITS*FORWARD_W-1:0] ex1_forward_b_reg;
  reg [NUM_UNITS*32-1:0] ex1_imm_reg;
  reg [NUM_UNITS*32-1:0] ex1_read_a_reg;
  reg [NUM_UNITS*32-1:0] ex1_read_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex1_valid_reg <= {NUM_UNITS{1'b0}};
      ex1_slot_reg <= {(NUM_UNITS * `PG_SLOT_W) {1'b0}};
      ex1_forward_a_reg <= {(NUM_UNITS * FORWARD_W) {1'b0}};
      ex1_forward_b_reg <= {(NUM_UNITS * FORWARD_W) {1'b0}};
    end else if (!hold) begin
      ex1_valid_reg <= issue_valid;
      ex1_slot_reg <= issue_slot;
      ex1_forward_a_reg <= issue_forward_a & use_a_mask;
      ex1_forward_b_reg <= issue_forward_b & use_b_mask;
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      ex1_imm_reg <= issue_imm;
      ex1_read_a_reg <= read_a_data;
      ex1_read_b_reg <= read_b_data;
    end
  end

  // unit outputs
  wire [NUM_UNITS-1:0] execute;
  wire [NUM_UNITS*32-1:0] result_value;
  wire [NUM_UNITS-1:0] result_wrote;
  wire [NUM_UNITS*32-1:0] writeback_value;
  wire [NUM_UNITS-1:0] writeback_wrote;
  wire [NUM_UNITS-1:0] writeback_load;
  wire [NUM_UNITS-1:0] unit_write_request;
  wire [NUM_UNITS-1:0] unit_pred_request;
  wire [NUM_UNITS-1:0] unit_acc_request;
  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] acc_read_index;
  wire [NUM_UNITS*`PG_ACC_W-1:0] acc_read_data;

  generate
    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_unit
      wire [`PG_SLOT_W-1:0] slot = ex1_slot_reg[u*`PG_SLOT_W+:`PG_SLOT_W];
      wire [31:0] operand_a_mux;
      wire [31:0] operand_b_mux;
      wire [1:0] network_hit;
      wire [2*32-1:0] network_value;
      wire load_valid_unit;
      wire [`PG_REG_IDX_W-1:0] load_rd_unit;
      wire [31:0] load_data_unit;

      // predicate test, reading the file after the previous bundle's compares
      assign execute[u] = ex1_valid_reg[u] && (pred_state[slot[`PG_F_PRED]] != slot[`PG_F_PSENSE]);

      // forwarding network, one net per producer and path
      for (k = 0; k < 2; k = k + 1) begin : g_operand
        wire [FORWARD_W-1:0] forward = (k == 0) ? ex1_forward_a_reg[u*FORWARD_W+:FORWARD_W] :
            ex1_forward_b_reg[u*FORWARD_W+:FORWARD_W];
        wire [NUM_UNITS-1:0] result_hit;
        wire [NUM_UNITS-1:0] core_hit;
        wire [NUM_UNITS-1:0] load_hit;
        wire [NUM_UNITS*32-1:0] result_term;
        wire [NUM_UNITS*32-1:0] core_term;
        wire [NUM_UNITS*32-1:0] load_term;
        reg [31:0] result_select;
        reg [31:0] core_select;
        reg [31:0] load_select;
        integer producer;

        for (p = 0; p < NUM_UNITS; p = p + 1) begin : g_producer
          wire [31:0] result_path = result_value[p*32+:32];
          wire [31:0] writeback_path = writeback_value[p*32+:32];

          assign result_hit[p] = forward[p] && result_wrote[p];
          assign core_hit[p] = forward[NUM_UNITS+p] && writeback_wrote[p] && !writeback_load[p];
          assign load_hit[p] = forward[NUM_UNITS+p] && writeback_wrote[p] && writeback_load[p];
          assign result_term[p*32+:32] = result_path & {32{result_hit[p]}};
          assign core_term[p*32+:32] = writeback_path & {32{core_hit[p]}};
          assign load_term[p*32+:32] = writeback_path & {32{load_hit[p]}};
        end

        always @* begin
          result_select = 32'd0;
          core_select   = 32'd0;
          load_select   = 32'd0;
          for (producer = 0; producer < NUM_UNITS; producer = producer + 1) begin
            result_select = result_select | result_term[producer*32+:32];
            core_select   = core_select | core_term[producer*32+:32];
            load_select   = load_select | load_term[producer*32+:32];
          end
        end

        // a non-load write-back is younger than a load write-back of the same cycle
        assign network_hit[k] = |{result_hit, core_hit, load_hit};
        assign network_value[k*32+:32] = (|result_hit) ? result_select :
            (|core_hit) ? core_select : load_select;
      end

      // read-port muxes
      assign operand_a_mux = network_hit[0] ? network_value[31:0] : ex1_read_a_reg[u*32+:32];
      assign operand_b_mux = network_hit[1] ? network_value[63:32] : ex1_read_b_reg[u*32+:32];

      // memory handoff in ex1 and load return in ex3, port u-LSU_BASE
      if (u >= LSU_BASE) begin : g_memory
        localparam PORT = u - LSU_BASE;

        assign mem_valid[PORT] = execute[u] && (slot[`PG_F_CLASS] == `PG_CLASS_MEM);
        assign mem_op[PORT*3+:3] = slot[`PG_F_OP];
        assign mem_base[PORT*32+:32] = operand_a_mux;
        assign mem_offset[PORT*32+:32] = ex1_imm_reg[u*32+:32];
        assign mem_store_data[PORT*32+:32] = operand_b_mux;
        assign mem_rd[PORT*`PG_REG_IDX_W+:`PG_REG_IDX_W] = slot[`PG_F_RD];

        assign load_valid_unit = load_valid[PORT];
        assign load_rd_unit = load_rd[PORT*`PG_REG_IDX_W+:`PG_REG_IDX_W];
        assign load_data_unit = load_data[PORT*32+:32];
      end else begin : g_no_memory
        assign load_valid_unit = 1'b0;
        assign load_rd_unit = {`PG_REG_IDX_W{1'b0}};
        assign load_data_unit = 32'd0;
      end

      pg_unit #(
          .OPS(UNIT_OPS[u*`PG_OPS_W+:`PG_OPS_W])
      ) u_unit (
          .clk(clk),
          .rst_n(rst_n),
          .hold(hold),
          .execute(execute[u]),
          .slot(slot),
          .immediate(ex1_imm_reg[u*32+:32]),
          .operand_a(operand_a_mux),
          .operand_b(operand_b_mux),
          .pred_write_request(unit_pred_request[u]),
          .pred_write_index(pred_write_index[u*`PG_PRED_IDX_W+:`PG_PRED_IDX_W]),
          .pred_write_value(pred_write_value[u]),
          .acc_read_index(acc_read_index[u*`PG_ACC_IDX_W+:`PG_ACC_IDX_W]),
          .acc_read_data(acc_read_data[u*`PG_ACC_W+:`PG_ACC_W]),
          .acc_write_request(unit_acc_request[u]),
          .acc_write_index(acc_write_index[u*`PG_ACC_IDX_W+:`PG_ACC_IDX_W]),
          .acc_write_data(acc_write_value[u*`PG_ACC_W+:`PG_ACC_W]),
          .load_valid(load_valid_unit),
          .load_rd(load_rd_unit),
          .load_data(load_data_unit),
          .write_request(unit_write_request[u]),
          .write_addr(rf_write_addr[u*`PG_REG_IDX_W+:`PG_REG_IDX_W]),
          .write_data(rf_write_data[u*32+:32]),
          .write_load(rf_write_load[u]),
          .result_value(result_value[u*32+:32]),
          .result_wrote(result_wrote[u]),
          .writeback_value(writeback_value[u*32+:32]),
          .writeback_wrote(writeback_wrote[u]),
          .writeback_load(writeback_load[u])
      );
    end
  endgenerate

  // writes happen only at edges without hold, and reset reports none
  wire write_allowed = rst_n && !hold;

  assign rf_write_enable   = unit_write_request & {NUM_UNITS{write_allowed}};
  assign pred_write_enable = unit_pred_request & {NUM_UNITS{write_allowed}};
  assign acc_write_enable  = unit_acc_request & {NUM_UNITS{write_allowed}};

  pg_predfile #(
      .NUM_UNITS(NUM_UNITS)
  ) u_predfile (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(pred_write_enable),
      .write_index(pred_write_index),
      .write_value(pred_write_value),
      .pred_state(pred_state)
  );

  pg_accfile #(
      .NUM_UNITS(NUM_UNITS)
  ) u_accfile (
      .clk(clk),
      .rst_n(rst_n),
      .read_index(acc_read_index),
      .read_data(acc_read_data),
      .write_enable(acc_write_enable),
      .write_index(acc_write_index),
      .write_data(acc_write_value)
  );

endmodule
