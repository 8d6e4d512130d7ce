`include "pg_defs.vh"

module pg_unit #(
    parameter [`PG_OPS_W-1:0] OPS = 3'b111
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           hold,
    input  wire                           valid,
    input  wire                           execute,
    input  wire                           duplicate,
    // the predicate fields are evaluated outside the unit
    // verilator lint_off UNUSEDSIGNAL
    input  wire [         `PG_SLOT_W-1:0] slot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                   31:0] immediate,
    input  wire [                   31:0] operand_a,
    input  wire [                   31:0] operand_b,
    output wire                           pred_write_request,
    output wire [     `PG_PRED_IDX_W-1:0] pred_write_index,
    output wire                           pred_write_value,
    output wire [      `PG_ACC_IDX_W-1:0] acc_read_index,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [          `PG_ACC_W-1:0] acc_read_data,
    // verilator lint_on UNUSEDSIGNAL
    output wire                           acc_write_request,
    output wire [      `PG_ACC_IDX_W-1:0] acc_write_index,
    output wire [          `PG_ACC_W-1:0] acc_write_data,
    input  wire                           load_valid,
    input  wire [      `PG_REG_IDX_W-1:0] load_rd,
    input  wire [                   31:0] load_data,
    output wire                           write_request,
    output wire [      `PG_REG_IDX_W-1:0] write_addr,
    output wire [                   31:0] write_data,
    output wire                           write_load,
    output wire [                   31:0] result_value,
    output wire                           result_wrote,
    output wire [                   31:0] writeback_value,
    output wire                           writeback_wrote,
    output wire                           writeback_load,
    // test accumulator inputs, unread on a unit without a multiply-accumulate operator
    // verilator lint_off UNUSEDSIGNAL
    input  wire                           test_mode,
    input  wire                           test_acc_load,
    input  wire [          `PG_ACC_W-1:0] test_acc_value,
    // verilator lint_on UNUSEDSIGNAL
    output wire [         `PG_MISR_W-1:0] observe_alu,
    output wire [         `PG_MISR_W-1:0] observe_shift,
    output wire                           observe_mac_valid,
    output wire [         `PG_MISR_W-1:0] observe_mac,
    output wire [    `PG_DUP_CHECK_W-1:0] check_value,
    output wire [`PG_DUP_MAC_CHECK_W-1:0] mac_check_value
);

  localparam HAS_ALU = OPS[`PG_OPS_ALU];
  localparam HAS_SHIFT = OPS[`PG_OPS_SHIFT];
  localparam HAS_MAC = OPS[`PG_OPS_MAC];

  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_RESULT = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_PRODUCT = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_READOUT = 2'd2;

  // decode
  wire [`PG_CLASS_W-1:0] op_class = slot[`PG_F_CLASS];
  wire [2:0] op = slot[`PG_F_OP];
  wire [3:0] fn = slot[`PG_F_FN];

  wire is_alu = HAS_ALU && (op_class == `PG_CLASS_ALU);
  wire is_shift = HAS_SHIFT && (op_class == `PG_CLASS_SHIFT);
  wire is_mac = HAS_MAC && (op_class == `PG_CLASS_MAC);
  wire is_compare = is_alu && ((op == `PG_ALU_CMP) || (op == `PG_ALU_CMPI));
  wire is_mul = is_mac && (op == `PG_MAC_MUL);
  wire is_accrd = is_mac && (op == `PG_MAC_ACCRD);
  wire is_link = (op_class == `PG_CLASS_CTRL) && (op == `PG_CTRL_CALL);
  wire forwards = (is_alu && !is_compare) || is_shift || is_link;
  wire writes_register = forwards || is_mul || is_accrd;

  // a duplicate runs its operator like a primary but writes no state
  wire active = valid || duplicate;

  // operator use in ex1, for the checkers
  // verilator lint_off UNUSEDSIGNAL
  wire alu_valid = active && (op_class == `PG_CLASS_ALU);
  wire shift_valid = active && (op_class == `PG_CLASS_SHIFT);
  wire mac_valid = active && (op_class == `PG_CLASS_MAC);
  // verilator lint_on UNUSEDSIGNAL

  // ex1 operators
  wire [31:0] alu_result;
  wire [31:0] shift_result;
  wire shift_saturated;

  // the operator nets exist on every unit and stay unread where the mac is absent
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] mac_product;
  wire [`PG_ACC_W-1:0] mac_accumulate;
  // verilator lint_on UNUSEDSIGNAL

  generate
    if (HAS_ALU) begin : g_alu
      pg_alu u_alu (
          .op(op),
          .fn(fn),
          .cond(slot[`PG_F_COND]),
          .operand_a(operand_a),
          .operand_b(operand_b),
          .immediate(immediate),
          .result(alu_result)
      );
    end else begin : g_no_alu
      assign alu_result = 32'd0;
    end

    if (HAS_SHIFT) begin : g_shifter
      pg_shifter u_shifter (
          .op(op),
          .fn(fn),
          .shamt(slot[`PG_F_SHAMT]),
          .operand_a(operand_a),
          .register_amount(operand_b[4:0]),
          .result(shift_result),
          .saturated(shift_saturated)
      );
    end else begin : g_no_shifter
      assign shift_result = 32'd0;
      assign shift_saturated = 1'b0;
    end
  endgenerate

  // self-test observation in ex1
  assign observe_alu = {{(`PG_MISR_W - 32) {1'b0}}, alu_result};
  assign observe_shift = {shift_saturated, {(`PG_MISR_W - 33) {1'b0}}, shift_result};

  // compares write the predicate at the end of ex1
  assign pred_write_request = execute && is_compare && (slot[`PG_F_PD] != 3'd0);
  assign pred_write_index = slot[`PG_F_PD];
  assign pred_write_value = alu_result[0];

  // ex1 result register
  reg                     ex2_write_reg;
  reg                     ex2_forward_reg;
  reg [     SOURCE_W-1:0] ex2_source_reg;
  reg [`PG_REG_IDX_W-1:0] ex2_rd_reg;
  reg [             31:0] ex2_result_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex2_write_reg <= 1'b0;
      ex2_forward_reg <= 1'b0;
      ex2_source_reg <= SOURCE_RESULT;
      ex2_rd_reg <= {`PG_REG_IDX_W{1'b0}};
    end else if (!hold) begin
      ex2_write_reg <= execute && writes_register;
      ex2_forward_reg <= execute && forwards;
      ex2_source_reg <= is_mul ? SOURCE_PRODUCT : is_accrd ? SOURCE_READOUT : SOURCE_RESULT;
      ex2_rd_reg <= slot[`PG_F_RD];
    end
  end

  // The result register also holds the compare copy of every alu and shift operation, whatever
  // its predicate. Only ex2_forward_reg and ex2_write_reg let the value leave the unit.
  wire check_load = active && (is_alu || is_shift);
  reg  ex2_saturated_reg;

  always @(posedge clk) begin
    if (!hold && ((execute && forwards) || check_load)) begin
      ex2_result_reg <= is_link ? immediate : is_shift ? shift_result : alu_result;
    end
  end

  always @(posedge clk) begin
    if (!hold && check_load) begin
      ex2_saturated_reg <= is_shift && shift_saturated;
    end
  end

  assign check_value = {ex2_saturated_reg, ex2_result_reg};

  // multiply-accumulate, ex1 and ex2
  wire [31:0] ex2_product;
  wire [31:0] readout;

  generate
    if (HAS_MAC) begin : g_mac
      reg ex2_acc_write_reg;
      reg [`PG_ACC_IDX_W-1:0] ex2_acc_index_reg;
      reg [`PG_ACC_IDX_W-1:0] ex2_acc_read_reg;
      reg ex2_clear_reg;
      reg ex2_subtract_reg;
      reg ex2_term_signed_reg;
      reg [4:0] ex2_shamt_reg;
      reg ex2_saturate_reg;
      reg [31:0] ex2_term_reg;
      reg ex2_test_reg;
      reg ex2_test_load_reg;
      reg ex2_product_out_reg;
      reg ex2_accrd_reg;
      reg [`PG_ACC_W-1:0] ex2_test_value_reg;
      reg [`PG_ACC_W-1:0] test_acc_reg;
      reg ex2_check_reg;
      reg [`PG_DUP_MAC_CHECK_W-1:0] mac_check_reg;

      wire is_accwr = op == `PG_MAC_ACCWR;
      wire is_macz = op == `PG_MAC_MACZ;
      wire is_msu = op == `PG_MAC_MSU;
      wire is_acc_write = is_mac && (is_accwr || is_macz || is_msu || (op == `PG_MAC_MAC));

      // accrd rounds through the accumulate adder with a term of 2^(shamt-1)
      wire [31:0] round_term = (fn[`PG_MFN_ROUND] && (slot[`PG_F_SHAMT] != 5'd0)) ?
          (32'd1 << (slot[`PG_F_SHAMT] - 5'd1)) : 32'd0;
      wire [31:0] term_next = is_accwr ? operand_a : is_accrd ? round_term : mac_product;

      always @(posedge clk) begin
        if (!rst_n) begin
          ex2_acc_write_reg <= 1'b0;
          ex2_acc_index_reg <= {`PG_ACC_IDX_W{1'b0}};
          ex2_acc_read_reg <= {`PG_ACC_IDX_W{1'b0}};
          ex2_clear_reg <= 1'b0;
          ex2_subtract_reg <= 1'b0;
          ex2_term_signed_reg <= 1'b0;
          ex2_shamt_reg <= 5'd0;
          ex2_saturate_reg <= 1'b0;
          ex2_test_reg <= 1'b0;
          ex2_test_load_reg <= 1'b0;
          ex2_product_out_reg <= 1'b0;
          ex2_accrd_reg <= 1'b0;
          ex2_check_reg <= 1'b0;
        end else if (!hold) begin
          ex2_acc_write_reg <= execute && is_acc_write;
          ex2_acc_index_reg <= slot[`PG_F_ACC];
          ex2_acc_read_reg <= is_accrd ? slot[`PG_F_ACC_SRC] : slot[`PG_F_ACC];
          ex2_clear_reg <= is_macz || is_accwr;
          ex2_subtract_reg <= is_msu;
          ex2_term_signed_reg <= is_accwr || (!is_accrd && !fn[`PG_MFN_UNSIGNED]);
          ex2_shamt_reg <= slot[`PG_F_SHAMT];
          ex2_saturate_reg <= fn[`PG_MFN_SAT];
          ex2_test_reg <= execute && is_mac && test_mode;
          ex2_test_load_reg <= test_acc_load;
          ex2_product_out_reg <= !is_accrd && !is_accwr;
          ex2_accrd_reg <= is_accrd;
          ex2_check_reg <= active && is_mac;
        end
      end

      always @(posedge clk) begin
        if (!hold && test_acc_load) begin
          ex2_test_value_reg <= test_acc_value;
        end
      end

      // private test accumulator, used instead of the file in test mode
      wire [`PG_ACC_W-1:0] test_source = ex2_test_load_reg ? ex2_test_value_reg : test_acc_reg;
      wire [`PG_ACC_W-1:0] test_after = ex2_acc_write_reg ? mac_accumulate : test_source;

      always @(posedge clk) begin
        if (!rst_n) begin
          test_acc_reg <= {`PG_ACC_W{1'b0}};
        end else if (!hold && ex2_test_reg) begin
          test_acc_reg <= test_after;
        end
      end

      // both sides of a pair need the term, also a duplicate and a primary predicated off
      always @(posedge clk) begin
        if (!hold && active && is_mac) begin
          ex2_term_reg <= term_next;
        end
      end

      pg_mac u_mac (
          .fn(fn[2:0]),
          .operand_a(operand_a),
          .operand_b(operand_b),
          .product(mac_product),
          .accumulator(test_mode ? test_source : acc_read_data),
          .clear(ex2_clear_reg),
          .subtract(ex2_subtract_reg),
          .term(ex2_term_reg),
          .term_signed(ex2_term_signed_reg),
          .accumulate(mac_accumulate)
      );

      // accrd read-out
      wire [`PG_ACC_W-1:0] shifted = $signed(mac_accumulate) >>> ex2_shamt_reg;
      wire fits = (&shifted[`PG_ACC_W-1:31]) || !(|shifted[`PG_ACC_W-1:31]);

      wire clamped = ex2_saturate_reg && !fits;

      assign readout = clamped ? (shifted[`PG_ACC_W-1] ? 32'h8000_0000 : 32'h7FFF_FFFF) :
          shifted[31:0];

      // T after the operation, its product or read-out, and the read-out clamp flag
      wire [31:0] observed_result = ex2_accrd_reg ? readout :
          ex2_product_out_reg ? ex2_term_reg : 32'd0;

      assign observe_mac_valid = ex2_test_reg;
      assign observe_mac = test_after ^ {{(`PG_MISR_W - 32) {1'b0}}, observed_result} ^
          {ex2_accrd_reg && clamped, {(`PG_MISR_W - 1) {1'b0}}};

      // compare copy, taken at the end of ex2
      always @(posedge clk) begin
        if (!hold && ex2_check_reg) begin
          mac_check_reg <= {ex2_accrd_reg && clamped, observed_result, mac_accumulate};
        end
      end

      assign mac_check_value = mac_check_reg;

      assign acc_read_index = ex2_acc_read_reg;
      assign acc_write_request = ex2_acc_write_reg && !test_mode;
      assign acc_write_index = ex2_acc_index_reg;
      assign acc_write_data = mac_accumulate;
      assign ex2_product = ex2_term_reg;
    end else begin : g_no_mac
      assign mac_product = 32'd0;
      assign mac_accumulate = {`PG_ACC_W{1'b0}};
      assign readout = 32'd0;
      assign acc_read_index = {`PG_ACC_IDX_W{1'b0}};
      assign acc_write_request = 1'b0;
      assign acc_write_index = {`PG_ACC_IDX_W{1'b0}};
      assign acc_write_data = {`PG_ACC_W{1'b0}};
      assign ex2_product = 32'd0;
      assign observe_mac_valid = 1'b0;
      assign observe_mac = {`PG_MISR_W{1'b0}};
      assign mac_check_value = {`PG_DUP_MAC_CHECK_W{1'b0}};
    end
  endgenerate

  // register write port, shared by ex2 results and ex3 loads
  wire [31:0] ex2_value = (ex2_source_reg == SOURCE_PRODUCT) ? ex2_product :
      (ex2_source_reg == SOURCE_READOUT) ? readout : ex2_result_reg;

  assign write_request = ex2_write_reg || load_valid;
  assign write_load = load_valid && !ex2_write_reg;
  assign write_addr = ex2_write_reg ? ex2_rd_reg : load_rd;
  assign write_data = ex2_write_reg ? ex2_value : load_data;

  assign result_value = ex2_result_reg;
  assign result_wrote = ex2_forward_reg;

  // write-back path register
  reg        writeback_wrote_reg;
  reg        writeback_load_reg;
  reg [31:0] writeback_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      writeback_wrote_reg <= 1'b0;
      writeback_load_reg  <= 1'b0;
    end else if (!hold) begin
      writeback_wrote_reg <= write_request;
      writeback_load_reg  <= write_load;
    end
  end

  always @(posedge clk) begin
    if (!hold && write_request) begin
      writeback_value_reg <= write_data;
    end
  end

  assign writeback_value = writeback_value_reg;
  assign writeback_wrote = writeback_wrote_reg;
  assign writeback_load  = writeback_load_reg;

endmodule
