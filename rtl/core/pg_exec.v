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
    input wire [NUM_UNITS-1:0] issue_capture,
    input wire [NUM_UNITS-1:0] issue_captured,
    input wire [NUM_UNITS*3-1:0] issue_capture_slot,
    input wire [NUM_UNITS-1:0] issue_dup,
    output wire [NUM_UNITS*`PG_DUP_CHECK_W-1:0] check_value,
    output wire [NUM_UNITS*`PG_DUP_MAC_CHECK_W-1:0] mac_check_value,
    input wire test_mode,
    input wire [NUM_UNITS*32-1:0] test_operand_a,
    input wire [NUM_UNITS*32-1:0] test_operand_b,
    input wire test_acc_load,
    input wire [`PG_ACC_W-1:0] test_acc_value,
    input wire [`PG_OBSERVE_W-1:0] test_observe_select,
    output wire [NUM_UNITS-1:0] test_observe_valid,
    output wire [NUM_UNITS*`PG_MISR_W-1:0] test_observe_value,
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
    output wire [NUM_UNITS*`PG_ACC_W-1:0] acc_write_value,
    input wire dbg_valid,
    input wire dbg_write,
    input wire [1:0] dbg_space,
    input wire [`PG_REG_IDX_W-1:0] dbg_index,
    input wire [31:0] dbg_wdata,
    output wire [31:0] dbg_rdata
);

  localparam LSU_BASE = NUM_UNITS - 2;
  localparam FORWARD_W = 2 * NUM_UNITS;
  localparam CAPTURE_SLOT_W = 3;

  localparam [1:0] SPACE_GPR = 2'd0;
  localparam [1:0] SPACE_PRED = 2'd1;
  localparam [1:0] SPACE_ACC_LO = 2'd2;
  localparam [1:0] SPACE_ACC_HI = 2'd3;

  // debug access of a halted core, on the control read port and unit 0's write ports, which
  // are idle while the core is halted. The rf_write outputs do not show debug writes.
  wire dbg_gpr = dbg_valid && (dbg_space == SPACE_GPR);
  wire dbg_pred = dbg_valid && (dbg_space == SPACE_PRED);
  wire dbg_acc = dbg_valid && ((dbg_space == SPACE_ACC_LO) || (dbg_space == SPACE_ACC_HI));
  wire dbg_gpr_write = dbg_gpr && dbg_write;
  wire dbg_pred_write = dbg_pred && dbg_write;
  wire dbg_acc_write = dbg_acc && dbg_write;
  wire [`PG_ACC_IDX_W-1:0] dbg_acc_index = dbg_index[`PG_ACC_IDX_W-1:0];
  wire [`PG_PRED_IDX_W-1:0] dbg_pred_index = dbg_index[`PG_PRED_IDX_W-1:0];
  wire [`PG_ACC_W-1:0] dbg_acc_value;
  wire [31:0] regfile_ctrl_data;

  // register read in rr
  wire [NUM_UNITS*32-1:0] read_a_data;
  wire [NUM_UNITS*32-1:0] read_b_data;
  wire [NUM_UNITS-1:0] regfile_write_enable;
  wire [NUM_UNITS*`PG_REG_IDX_W-1:0] regfile_write_addr;
  wire [NUM_UNITS*32-1:0] regfile_write_data;
  wire [NUM_UNITS-1:0] regfile_write_load;

  assign regfile_write_enable = rf_write_enable | {{(NUM_UNITS - 1) {1'b0}}, dbg_gpr_write};
  assign regfile_write_addr[`PG_REG_IDX_W-1:0] = dbg_gpr_write ? dbg_index :
      rf_write_addr[`PG_REG_IDX_W-1:0];
  assign regfile_write_addr[NUM_UNITS*`PG_REG_IDX_W-1:`PG_REG_IDX_W] =
      rf_write_addr[NUM_UNITS*`PG_REG_IDX_W-1:`PG_REG_IDX_W];
  assign regfile_write_data = {
    rf_write_data[NUM_UNITS*32-1:32], dbg_gpr_write ? dbg_wdata : rf_write_data[31:0]
  };
  assign regfile_write_load = rf_write_load & ~{{(NUM_UNITS - 1) {1'b0}}, dbg_gpr_write};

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
      .ctrl_read_addr(dbg_gpr ? dbg_index : ctrl_read_addr),
      .ctrl_read_data(regfile_ctrl_data),
      .write_enable(regfile_write_enable),
      .write_addr(regfile_write_addr),
      .write_data(regfile_write_data),
      .write_load(regfile_write_load)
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
  reg [NUM_UNITS-1:0] ex1_dup_reg;
  reg [NUM_UNITS*`PG_SLOT_W-1:0] ex1_slot_reg;
  reg [NUM_UNITS*FORWARD_W-1:0] ex1_forward_a_reg;
  reg [NUM_UNITS*FORWARD_W-1:0] ex1_forward_b_reg;
  reg [NUM_UNITS*32-1:0] ex1_imm_reg;
  reg [NUM_UNITS*32-1:0] ex1_read_a_reg;
  reg [NUM_UNITS*32-1:0] ex1_read_b_reg;
  reg [NUM_UNITS-1:0] ex1_use_a_reg;
  reg [NUM_UNITS-1:0] ex1_use_b_reg;
  reg [NUM_UNITS-1:0] ex1_capture_reg;
  reg [NUM_UNITS-1:0] ex1_captured_reg;
  reg [NUM_UNITS*CAPTURE_SLOT_W-1:0] ex1_capture_slot_reg;
  reg ex1_test_acc_load_reg;
  reg [`PG_ACC_W-1:0] ex1_test_acc_value_reg;
  reg [`PG_OBSERVE_W-1:0] observe_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex1_valid_reg <= {NUM_UNITS{1'b0}};
      ex1_dup_reg <= {NUM_UNITS{1'b0}};
      ex1_slot_reg <= {(NUM_UNITS * `PG_SLOT_W) {1'b0}};
      ex1_forward_a_reg <= {(NUM_UNITS * FORWARD_W) {1'b0}};
      ex1_forward_b_reg <= {(NUM_UNITS * FORWARD_W) {1'b0}};
      ex1_use_a_reg <= {NUM_UNITS{1'b0}};
      ex1_use_b_reg <= {NUM_UNITS{1'b0}};
      ex1_capture_reg <= {NUM_UNITS{1'b0}};
      ex1_captured_reg <= {NUM_UNITS{1'b0}};
      ex1_capture_slot_reg <= {(NUM_UNITS * CAPTURE_SLOT_W) {1'b0}};
      ex1_test_acc_load_reg <= 1'b0;
      observe_select_reg <= `PG_OBSERVE_ALU;
    end else if (!hold) begin
      ex1_valid_reg <= issue_valid;
      ex1_dup_reg <= issue_dup;
      ex1_slot_reg <= issue_slot;
      ex1_forward_a_reg <= issue_forward_a & use_a_mask;
      ex1_forward_b_reg <= issue_forward_b & use_b_mask;
      ex1_use_a_reg <= issue_use_a;
      ex1_use_b_reg <= issue_use_b;
      ex1_capture_reg <= issue_capture;
      ex1_captured_reg <= issue_captured;
      ex1_capture_slot_reg <= issue_capture_slot;
      ex1_test_acc_load_reg <= test_acc_load;
      observe_select_reg <= test_observe_select;
    end
  end

  // test operands replace the register-file read data at the mux input
  always @(posedge clk) begin
    if (!hold) begin
      ex1_imm_reg <= issue_imm;
      ex1_read_a_reg <= test_mode ? test_operand_a : read_a_data;
      ex1_read_b_reg <= test_mode ? test_operand_b : read_b_data;
    end
  end

  always @(posedge clk) begin
    if (!hold && test_acc_load) begin
      ex1_test_acc_value_reg <= test_acc_value;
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

  // capture network outputs and capture registers, one set per slot
  wire [NUM_UNITS*32-1:0] clean_a;
  wire [NUM_UNITS*32-1:0] clean_b;
  wire [NUM_UNITS-1:0] clean_pred;
  reg [NUM_UNITS*32-1:0] capture_a_reg;
  reg [NUM_UNITS*32-1:0] capture_b_reg;
  reg [NUM_UNITS-1:0] capture_pred_reg;

  // observation
  wire [NUM_UNITS-1:0] observe_valid_next;
  wire [NUM_UNITS*`PG_MISR_W-1:0] observe_value_next;

  generate
    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_unit
      wire [`PG_SLOT_W-1:0] slot = ex1_slot_reg[u*`PG_SLOT_W+:`PG_SLOT_W];
      wire [31:0] operand_a_mux;
      wire [31:0] operand_b_mux;
      wire [1:0] network_hit;
      wire [2*32-1:0] network_value;
      wire [2*32-1:0] clean_value;
      wire [31:0] register_a;
      wire [31:0] register_b;
      wire predicate_pass;
      wire [`PG_MISR_W-1:0] observe_alu;
      wire [`PG_MISR_W-1:0] observe_shift;
      wire observe_mac_valid;
      wire [`PG_MISR_W-1:0] observe_mac;
      reg [31:0] captured_a;
      reg [31:0] captured_b;
      reg captured_pred;
      integer source;
      wire load_valid_unit;
      wire [`PG_REG_IDX_W-1:0] load_rd_unit;
      wire [31:0] load_data_unit;

      // predicate test, reading the file after the previous bundle's compares
      assign clean_pred[u] = pred_state[slot[`PG_F_PRED]] != slot[`PG_F_PSENSE];
      assign predicate_pass = ex1_captured_reg[u] ? captured_pred : clean_pred[u];
      assign execute[u] = ex1_valid_reg[u] && predicate_pass;

      // a delayed operation takes the capture registers of its slot
      always @* begin
        captured_a = 32'd0;
        captured_b = 32'd0;
        captured_pred = 1'b0;
        for (source = 0; source < NUM_UNITS; source = source + 1) begin
          if (ex1_capture_slot_reg[u*CAPTURE_SLOT_W+:CAPTURE_SLOT_W] == source[CAPTURE_SLOT_W-1:0]) begin
            captured_a = captured_a | capture_a_reg[source*32+:32];
            captured_b = captured_b | capture_b_reg[source*32+:32];
            captured_pred = captured_pred | capture_pred_reg[source];
          end
        end
      end

      assign register_a = ex1_captured_reg[u] ? captured_a : ex1_read_a_reg[u*32+:32];
      assign register_b = ex1_captured_reg[u] ? captured_b : ex1_read_b_reg[u*32+:32];

      // checker nets, duplicates included
      wire lane_active = ex1_valid_reg[u] || ex1_dup_reg[u];
      // verilator lint_off UNUSEDSIGNAL
      wire operand_a_used = lane_active && ex1_use_a_reg[u];
      wire operand_b_used = lane_active && ex1_use_b_reg[u];
      // verilator lint_on UNUSEDSIGNAL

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
        wire [NUM_UNITS*32-1:0] clean_result_term;
        wire [NUM_UNITS*32-1:0] clean_core_term;
        wire [NUM_UNITS*32-1:0] clean_load_term;
        reg [31:0] result_select;
        reg [31:0] core_select;
        reg [31:0] load_select;
        reg [31:0] clean_result_select;
        reg [31:0] clean_core_select;
        reg [31:0] clean_load_select;
        integer producer;

        for (p = 0; p < NUM_UNITS; p = p + 1) begin : g_producer
          wire [31:0] result_path = result_value[p*32+:32];
          wire [31:0] writeback_path = writeback_value[p*32+:32];
          // verilator lint_off UNUSEDSIGNAL
          wire result_selected = lane_active && forward[p];
          wire writeback_selected = lane_active && forward[NUM_UNITS+p];
          // verilator lint_on UNUSEDSIGNAL

          assign result_hit[p] = forward[p] && result_wrote[p];
          assign core_hit[p] = forward[NUM_UNITS+p] && writeback_wrote[p] && !writeback_load[p];
          assign load_hit[p] = forward[NUM_UNITS+p] && writeback_wrote[p] && writeback_load[p];
          assign result_term[p*32+:32] = result_path & {32{result_hit[p]}};
          assign core_term[p*32+:32] = writeback_path & {32{core_hit[p]}};
          assign load_term[p*32+:32] = writeback_path & {32{load_hit[p]}};

          // the capture network reads the producer registers, never the path nets
          assign clean_result_term[p*32+:32] = result_value[p*32+:32] & {32{result_hit[p]}};
          assign clean_core_term[p*32+:32] = writeback_value[p*32+:32] & {32{core_hit[p]}};
          assign clean_load_term[p*32+:32] = writeback_value[p*32+:32] & {32{load_hit[p]}};
        end

        always @* begin
          result_select = 32'd0;
          core_select = 32'd0;
          load_select = 32'd0;
          clean_result_select = 32'd0;
          clean_core_select = 32'd0;
          clean_load_select = 32'd0;
          for (producer = 0; producer < NUM_UNITS; producer = producer + 1) begin
            result_select = result_select | result_term[producer*32+:32];
            core_select = core_select | core_term[producer*32+:32];
            load_select = load_select | load_term[producer*32+:32];
            clean_result_select = clean_result_select | clean_result_term[producer*32+:32];
            clean_core_select = clean_core_select | clean_core_term[producer*32+:32];
            clean_load_select = clean_load_select | clean_load_term[producer*32+:32];
          end
        end

        // a non-load write-back is younger than a load write-back of the same cycle
        assign network_hit[k] = |{result_hit, core_hit, load_hit};
        assign network_value[k*32+:32] = (|result_hit) ? result_select :
            (|core_hit) ? core_select : load_select;
        assign clean_value[k*32+:32] = (|result_hit) ? clean_result_select :
            (|core_hit) ? clean_core_select : clean_load_select;
      end

      // read-port muxes
      assign operand_a_mux = network_hit[0] ? network_value[31:0] : register_a;
      assign operand_b_mux = network_hit[1] ? network_value[63:32] : register_b;

      // capture of a delayed slot's operands, beside the read-port muxes
      assign clean_a[u*32+:32] = network_hit[0] ? clean_value[31:0] : ex1_read_a_reg[u*32+:32];
      assign clean_b[u*32+:32] = network_hit[1] ? clean_value[63:32] : ex1_read_b_reg[u*32+:32];

      // self-test observation
      reg observe_valid;
      reg [`PG_MISR_W-1:0] observe_value;

      always @* begin
        case (observe_select_reg)
          `PG_OBSERVE_ALU: begin
            observe_valid = ex1_valid_reg[u];
            observe_value = observe_alu;
          end
          `PG_OBSERVE_SHIFT: begin
            observe_valid = ex1_valid_reg[u];
            observe_value = observe_shift;
          end
          `PG_OBSERVE_MAC: begin
            observe_valid = observe_mac_valid;
            observe_value = observe_mac;
          end
          `PG_OBSERVE_OPERAND_A: begin
            observe_valid = ex1_valid_reg[u];
            observe_value = {{(`PG_MISR_W - 32) {1'b0}}, operand_a_mux};
          end
          default: begin
            observe_valid = ex1_valid_reg[u];
            observe_value = {{(`PG_MISR_W - 32) {1'b0}}, operand_b_mux};
          end
        endcase
      end

      assign observe_valid_next[u] = test_mode && observe_valid;
      assign observe_value_next[u*`PG_MISR_W+:`PG_MISR_W] = observe_value;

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
          .valid(ex1_valid_reg[u]),
          .execute(execute[u]),
          .duplicate(ex1_dup_reg[u]),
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
          .writeback_load(writeback_load[u]),
          .test_mode(test_mode),
          .test_acc_load(ex1_test_acc_load_reg),
          .test_acc_value(ex1_test_acc_value_reg),
          .observe_alu(observe_alu),
          .observe_shift(observe_shift),
          .observe_mac_valid(observe_mac_valid),
          .observe_mac(observe_mac),
          .check_value(check_value[u*`PG_DUP_CHECK_W+:`PG_DUP_CHECK_W]),
          .mac_check_value(mac_check_value[u*`PG_DUP_MAC_CHECK_W+:`PG_DUP_MAC_CHECK_W])
      );
    end
  endgenerate

  // capture registers, written in ex1 of a first issue cycle
  generate
    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_capture
      always @(posedge clk) begin
        if (!rst_n) begin
          capture_pred_reg[u] <= 1'b0;
        end else if (!hold && ex1_capture_reg[u]) begin
          capture_pred_reg[u] <= clean_pred[u];
        end
      end

      always @(posedge clk) begin
        if (!hold && ex1_capture_reg[u]) begin
          capture_a_reg[u*32+:32] <= clean_a[u*32+:32];
          capture_b_reg[u*32+:32] <= clean_b[u*32+:32];
        end
      end
    end
  endgenerate

  // observation registers, one cycle after the observed stage
  reg [NUM_UNITS-1:0] test_observe_valid_reg;
  reg [NUM_UNITS*`PG_MISR_W-1:0] test_observe_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      test_observe_valid_reg <= {NUM_UNITS{1'b0}};
    end else begin
      test_observe_valid_reg <= observe_valid_next & {NUM_UNITS{!hold}};
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      test_observe_value_reg <= observe_value_next;
    end
  end

  assign test_observe_valid = test_observe_valid_reg;
  assign test_observe_value = test_observe_value_reg;

  // writes happen only at edges without hold, and reset reports none
  wire write_allowed = rst_n && !hold;

  assign rf_write_enable = unit_write_request & {NUM_UNITS{write_allowed}};
  assign pred_write_enable = unit_pred_request & {NUM_UNITS{write_allowed}};
  assign acc_write_enable = unit_acc_request & {NUM_UNITS{write_allowed}};

  assign ctrl_read_data = regfile_ctrl_data;

  // debug writes take unit 0's predicate and accumulator ports
  wire [NUM_UNITS-1:0] predfile_write_enable = pred_write_enable |
      {{(NUM_UNITS - 1) {1'b0}}, dbg_pred_write};
  wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] predfile_write_index = {
    pred_write_index[NUM_UNITS*`PG_PRED_IDX_W-1:`PG_PRED_IDX_W],
    dbg_pred_write ? dbg_pred_index : pred_write_index[`PG_PRED_IDX_W-1:0]
  };
  wire [NUM_UNITS-1:0] predfile_write_value = {
    pred_write_value[NUM_UNITS-1:1], dbg_pred_write ? dbg_wdata[0] : pred_write_value[0]
  };

  wire [`PG_ACC_W-1:0] dbg_acc_merged = (dbg_space == SPACE_ACC_LO) ?
      {dbg_acc_value[`PG_ACC_W-1:32], dbg_wdata} : {dbg_wdata[`PG_ACC_W-33:0], dbg_acc_value[31:0]};
  wire [NUM_UNITS-1:0] accfile_write_enable = acc_write_enable |
      {{(NUM_UNITS - 1) {1'b0}}, dbg_acc_write};
  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] accfile_write_index = {
    acc_write_index[NUM_UNITS*`PG_ACC_IDX_W-1:`PG_ACC_IDX_W],
    dbg_acc_write ? dbg_acc_index : acc_write_index[`PG_ACC_IDX_W-1:0]
  };
  wire [NUM_UNITS*`PG_ACC_W-1:0] accfile_write_data = {
    acc_write_value[NUM_UNITS*`PG_ACC_W-1:`PG_ACC_W],
    dbg_acc_write ? dbg_acc_merged : acc_write_value[`PG_ACC_W-1:0]
  };

  pg_predfile #(
      .NUM_UNITS(NUM_UNITS)
  ) u_predfile (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(predfile_write_enable),
      .write_index(predfile_write_index),
      .write_value(predfile_write_value),
      .pred_state(pred_state)
  );

  pg_accfile #(
      .NUM_UNITS(NUM_UNITS)
  ) u_accfile (
      .clk(clk),
      .rst_n(rst_n),
      .read_index(acc_read_index),
      .read_data(acc_read_data),
      .write_enable(accfile_write_enable),
      .write_index(accfile_write_index),
      .write_data(accfile_write_data),
      .debug_index(dbg_acc_index),
      .debug_data(dbg_acc_value)
  );

  // debug read data, registered
  reg [31:0] dbg_rdata_reg;
  reg [31:0] dbg_rdata_next;

  always @* begin
    case (dbg_space)
      SPACE_GPR: dbg_rdata_next = regfile_ctrl_data;
      SPACE_PRED: dbg_rdata_next = {31'd0, pred_state[dbg_pred_index]};
      SPACE_ACC_LO: dbg_rdata_next = dbg_acc_value[31:0];
      default: dbg_rdata_next = {{(64 - `PG_ACC_W) {1'b0}}, dbg_acc_value[`PG_ACC_W-1:32]};
    endcase
  end

  always @(posedge clk) begin
    if (dbg_valid) begin
      dbg_rdata_reg <= dbg_rdata_next;
    end
  end

  assign dbg_rdata = dbg_rdata_reg;

endmodule
