`include "pg_defs.vh"

module pg_selftest #(
    parameter CORE_ID = 0,
    parameter NUM_UNITS = 6,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input wire clk,
    input wire rst_n,
    input wire hold,
    input wire start,
    output wire busy,
    output wire done,
    output wire diag_done,
    output wire [31:0] cycles,
    input wire guard_start,
    output wire guard_done,
    output wire guard_port_pass,
    output wire test_mode,
    output wire [NUM_UNITS-1:0] issue_valid,
    output wire [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    output wire [NUM_UNITS*32-1:0] issue_imm,
    output wire [NUM_UNITS-1:0] issue_use_a,
    output wire [NUM_UNITS-1:0] issue_use_b,
    output wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    output wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    output wire [NUM_UNITS*32-1:0] test_operand_a,
    output wire [NUM_UNITS*32-1:0] test_operand_b,
    output wire test_acc_load,
    output wire [`PG_ACC_W-1:0] test_acc_value,
    output wire [`PG_OBSERVE_W-1:0] test_observe_select,
    input wire [NUM_UNITS-1:0] test_observe_valid,
    input wire [NUM_UNITS*`PG_MISR_W-1:0] test_observe_value,
    output wire [NUM_UNITS*3-1:0] fmap_op,
    output wire [NUM_UNITS*2-1:0] fmap_mux,
    output wire [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    output wire m_test_req_valid,
    input wire m_test_req_ready,
    output wire [`PG_BUS_AW-1:0] m_test_req_addr,
    output wire m_test_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_test_req_len,
    output wire m_test_req_last,
    output wire [`PG_BUS_DW-1:0] m_test_req_wdata,
    output wire [`PG_BUS_SW-1:0] m_test_req_wstrb,
    input wire m_test_rsp_valid,
    output wire m_test_rsp_ready,
    input wire [`PG_BUS_DW-1:0] m_test_rsp_rdata,
    input wire [2-1:0] m_test_rsp_err,
    input wire m_test_rsp_last
);

  localparam NU = NUM_UNITS;
  localparam FORWARD_W = 2 * NU;
  localparam SESSION_W = 6;
  localparam PATTERN_W = 12;
  localparam [SESSION_W-1:0] LAST_SESSION = `PG_SESSIONS_MAX - 1;
  localparam [PATTERN_W-1:0] CORNER_END = `PG_CORNER_PATTERNS;
  localparam [PATTERN_W-1:0] WALK_END = `PG_CORNER_PATTERNS + `PG_WALK_PATTERNS;
  localparam [PATTERN_W-1:0] RANDOM_END = WALK_END + `PG_RANDOM_PATTERNS;
  localparam [PATTERN_W-1:0] PORT_PATTERNS = `PG_PORT_PATTERNS;
  localparam [2:0] DRAIN_CYCLES = 3'd6;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETUP = 3'd1;
  localparam [STATE_W-1:0] ST_APPLY = 3'd2;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd3;
  localparam [STATE_W-1:0] ST_CHECK = 3'd4;
  localparam [STATE_W-1:0] ST_WRITE = 3'd5;

  // forced to 0 by a testbench to stall pattern application
  wire pattern_enable = 1'b1;

  reg [STATE_W-1:0] state_reg;
  reg [SESSION_W-1:0] session_reg;
  reg [PATTERN_W-1:0] pattern_reg;
  reg [1:0] phase_reg;
  reg [2:0] drain_reg;
  reg [31:0] lfsr_reg;
  reg [31:0] cycles_reg;
  reg counting_reg;
  reg done_reg;

  // session decode
  wire is_operator = session_reg < `PG_SESSION_MUX;
  wire is_mux = !is_operator && (session_reg < `PG_SESSION_PATH);
  wire is_path = session_reg >= `PG_SESSION_PATH;
  wire [4:0] path_index = session_reg[4:0] - 5'd`PG_SESSION_PATH;
  wire [1:0] operator = session_reg[1:0];
  wire operand = is_mux ? !session_reg[0] : path_index[0];
  wire path = path_index[1];
  wire [2:0] producer = path_index[4:2];
  wire is_mac_session = is_operator && (operator == `PG_OPERATOR_MAC);

  // units taking part, and producers that can pass a value through unchanged with an operator
  // whose own session passed: the ALU, else the shifter
  wire [NU-1:0] has_operator;
  wire [NU-1:0] alu_clean;
  wire [NU-1:0] shift_clean;
  wire [NU-1:0] producer_select;
  reg [NU*3-1:0] fmap_op_reg;

  genvar u;
  generate
    for (u = 0; u < NU; u = u + 1) begin : g_mix
      localparam [`PG_OPS_W-1:0] OPS = UNIT_OPS[u*`PG_OPS_W+:`PG_OPS_W];

      assign has_operator[u] = (operator == `PG_OPERATOR_MAC) ? OPS[`PG_OPS_MAC] :
          (operator == `PG_OPERATOR_SHIFT) ? OPS[`PG_OPS_SHIFT] : OPS[`PG_OPS_ALU];
      assign alu_clean[u] = OPS[`PG_OPS_ALU] && !fmap_op_reg[3*u+`PG_OPERATOR_ALU];
      assign shift_clean[u] = OPS[`PG_OPS_SHIFT] && !fmap_op_reg[3*u+`PG_OPERATOR_SHIFT];
      assign producer_select[u] = producer == u;
    end
  endgenerate

  // a forwarding session whose producer has no such operator is skipped, so that a fault that its
  // operator session found marks no path
  wire producer_alu = |(producer_select & alu_clean);
  wire producer_shift = |(producer_select & shift_clean);
  wire [NU-1:0] taking_part = is_operator ? has_operator : {NU{1'b1}};
  wire skip_session = is_path && !producer_alu && !producer_shift;
  wire [1:0] last_phase = is_path ? {path, !path} : 2'd0;

  // top-off patterns of the generated table follow the random ones in operator sessions
  wire [8:0] topoff_count;
  wire [2:0] topoff_op;
  wire [3:0] topoff_fn;
  wire [4:0] topoff_select;
  wire [31:0] topoff_a;
  wire [31:0] topoff_b;
  wire [31:0] topoff_imm;
  wire topoff_load;
  wire [`PG_ACC_W-1:0] topoff_acc;
  wire topoff = is_operator && (pattern_reg >= RANDOM_END);
  // at most 256 top-off patterns, so the index is the low byte of the offset
  wire [7:0] topoff_index = pattern_reg[7:0] - RANDOM_END[7:0];

  pg_selftest_topoff u_topoff (
      .operator (operator),
      .index    (topoff_index),
      .count    (topoff_count),
      .op       (topoff_op),
      .fn       (topoff_fn),
      .select   (topoff_select),
      .operand_a(topoff_a),
      .operand_b(topoff_b),
      .immediate(topoff_imm),
      .acc_load (topoff_load),
      .acc_value(topoff_acc)
  );

  wire [PATTERN_W-1:0] pattern_count = is_operator ? RANDOM_END + {{(PATTERN_W - 9) {1'b0}}, topoff_count} :
      PORT_PATTERNS;
  wire last_pattern = pattern_reg == pattern_count - 1'b1;

  // pattern generator
  wire [31:0] lfsr_next;
  wire [31:0] pattern_value;
  wire [31:0] pattern_a;
  wire [31:0] pattern_b;
  wire [`PG_SLOT_W-1:0] pattern_slot;
  wire pattern_writes;
  wire [31:0] pattern_imm;
  wire pattern_acc_load;
  wire [`PG_ACC_W-1:0] pattern_acc_value;

  pg_selftest_pattern u_pattern (
      .state(lfsr_reg),
      .operator(operator),
      .corner(pattern_reg < CORNER_END),
      .walk((pattern_reg >= CORNER_END) && (pattern_reg < WALK_END)),
      .pattern_index(pattern_reg[5:0]),
      .topoff(topoff),
      .topoff_op(topoff_op),
      .topoff_fn(topoff_fn),
      .topoff_select(topoff_select),
      .topoff_a(topoff_a),
      .topoff_b(topoff_b),
      .topoff_imm(topoff_imm),
      .topoff_load(topoff_load),
      .topoff_acc(topoff_acc),
      .next_state(lfsr_next),
      .value(pattern_value),
      .operand_a(pattern_a),
      .operand_b(pattern_b),
      .slot(pattern_slot),
      .writes_register(pattern_writes),
      .immediate(pattern_imm),
      .acc_load(pattern_acc_load),
      .acc_value(pattern_acc_value)
  );

  // sequencing
  wire applying = (state_reg == ST_APPLY) && !hold;
  wire first_phase = phase_reg == 2'd0;
  wire advance = applying && (!first_phase || pattern_enable);
  wire pattern_end = advance && (phase_reg == last_phase);
  wire bus_done;
  wire bus_ok;
  wire bus_guard_done;
  wire bus_guard_pass;
  wire write_start = (state_reg == ST_CHECK) && (session_reg == LAST_SESSION);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      session_reg <= {SESSION_W{1'b0}};
      pattern_reg <= {PATTERN_W{1'b0}};
      phase_reg <= 2'd0;
      drain_reg <= 3'd0;
      lfsr_reg <= 32'd0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg   <= ST_SETUP;
            session_reg <= {SESSION_W{1'b0}};
          end
        end
        ST_SETUP: begin
          lfsr_reg <= `PG_LFSR_SEED + {{(32 - SESSION_W) {1'b0}}, session_reg};
          pattern_reg <= {PATTERN_W{1'b0}};
          phase_reg <= 2'd0;
          if (skip_session) begin
            state_reg <= ST_CHECK;
          end else begin
            state_reg <= ST_APPLY;
          end
        end
        ST_APPLY: begin
          if (advance) begin
            phase_reg <= pattern_end ? 2'd0 : phase_reg + 2'd1;
            if (first_phase) begin
              lfsr_reg <= lfsr_next;
            end
            if (pattern_end) begin
              pattern_reg <= pattern_reg + 1'b1;
              if (last_pattern) begin
                state_reg <= ST_DRAIN;
                drain_reg <= DRAIN_CYCLES;
              end
            end
          end
        end
        ST_DRAIN: begin
          if (!hold) begin
            drain_reg <= drain_reg - 3'd1;
            if (drain_reg == 3'd1) begin
              state_reg <= ST_CHECK;
            end
          end
        end
        ST_CHECK: begin
          if (session_reg == LAST_SESSION) begin
            state_reg <= ST_WRITE;
          end else begin
            session_reg <= session_reg + 1'b1;
            state_reg   <= ST_SETUP;
          end
        end
        ST_WRITE: begin
          if (bus_done) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // duration, from start to the end of the last comparison
  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_reg   <= 32'd0;
      counting_reg <= 1'b0;
    end else if (state_reg == ST_IDLE && start) begin
      cycles_reg   <= 32'd1;
      counting_reg <= 1'b1;
    end else if (counting_reg) begin
      cycles_reg   <= cycles_reg + 32'd1;
      counting_reg <= !write_start;
    end
  end

  // issue packet, registered
  reg [NU-1:0] issue_valid_reg;
  reg [NU*`PG_SLOT_W-1:0] issue_slot_reg;
  reg [NU*32-1:0] issue_imm_reg;
  reg [NU-1:0] issue_use_a_reg;
  reg [NU-1:0] issue_use_b_reg;
  reg [NU*FORWARD_W-1:0] issue_forward_a_reg;
  reg [NU*FORWARD_W-1:0] issue_forward_b_reg;
  reg [NU*32-1:0] operand_a_reg;
  reg [NU*32-1:0] operand_b_reg;
  reg acc_load_reg;
  reg [`PG_ACC_W-1:0] acc_value_reg;
  reg [`PG_OBSERVE_W-1:0] observe_select_reg;
  reg test_mode_reg;

  // observation flags, aligned with the exec stages: rr, ex1, ex1 observed, ex2 observed
  reg [3:0] observe_flag_reg;

  reg [NU-1:0] valid_next;
  reg [NU*`PG_SLOT_W-1:0] slot_next;
  reg [NU*32-1:0] imm_next;
  reg [NU-1:0] use_a_next;
  reg [NU-1:0] use_b_next;
  reg [NU*FORWARD_W-1:0] forward_a_next;
  reg [NU*FORWARD_W-1:0] forward_b_next;
  reg [NU*32-1:0] operand_a_next;
  reg [NU*32-1:0] operand_b_next;
  reg flag_next;
  reg [`PG_SLOT_W-1:0] producer_slot;
  integer unit;

  // a producer without a passing alu passes the value through its shifter
  always @* begin
    producer_slot = {`PG_SLOT_W{1'b0}};
    if (producer_alu) begin
      producer_slot[`PG_F_CLASS] = `PG_CLASS_ALU;
      producer_slot[`PG_F_OP] = `PG_ALU_RR;
      producer_slot[`PG_F_FN] = `PG_FN_MOV;
    end else begin
      producer_slot[`PG_F_CLASS] = `PG_CLASS_SHIFT;
      producer_slot[`PG_F_OP] = `PG_SHIFT_RI;
      producer_slot[`PG_F_FN] = `PG_SFN_SHL;
    end
    producer_slot[`PG_F_RD] = 6'd1;
  end

  always @* begin
    valid_next = {NU{1'b0}};
    slot_next = {(NU * `PG_SLOT_W) {1'b0}};
    imm_next = {(NU * 32) {1'b0}};
    use_a_next = {NU{1'b0}};
    use_b_next = {NU{1'b0}};
    forward_a_next = {(NU * FORWARD_W) {1'b0}};
    forward_b_next = {(NU * FORWARD_W) {1'b0}};
    operand_a_next = {(NU * 32) {1'b0}};
    operand_b_next = {(NU * 32) {1'b0}};
    flag_next = 1'b0;
    if (advance) begin
      for (unit = 0; unit < NU; unit = unit + 1) begin
        if (is_operator) begin
          valid_next[unit] = taking_part[unit];
          slot_next[unit*`PG_SLOT_W+:`PG_SLOT_W] = pattern_slot |
              (pattern_writes ? (unit << 16) : {`PG_SLOT_W{1'b0}});
          imm_next[unit*32+:32] = pattern_imm;
          use_a_next[unit] = 1'b1;
          use_b_next[unit] = 1'b1;
          operand_a_next[unit*32+:32] = pattern_a;
          operand_b_next[unit*32+:32] = pattern_b;
          flag_next = 1'b1;
        end else if (is_mux) begin
          valid_next[unit] = 1'b1;
          use_a_next[unit] = !operand;
          use_b_next[unit] = operand;
          operand_a_next[unit*32+:32] = operand ? 32'd0 : pattern_value;
          operand_b_next[unit*32+:32] = operand ? pattern_value : 32'd0;
          flag_next = 1'b1;
        end else if (first_phase) begin
          valid_next[unit] = producer_select[unit];
          slot_next[unit*`PG_SLOT_W+:`PG_SLOT_W] = producer_slot;
          use_a_next[unit] = producer_select[unit];
          operand_a_next[unit*32+:32] = pattern_value;
        end else if (phase_reg == last_phase) begin
          valid_next[unit] = 1'b1;
          use_a_next[unit] = !operand;
          use_b_next[unit] = operand;
          forward_a_next[unit*FORWARD_W+:FORWARD_W] = operand ? {FORWARD_W{1'b0}} :
              {{NU{path}}, {NU{!path}}};
          forward_b_next[unit*FORWARD_W+:FORWARD_W] = !operand ? {FORWARD_W{1'b0}} :
              {{NU{path}}, {NU{!path}}};
          flag_next = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= {NU{1'b0}};
      acc_load_reg <= 1'b0;
      observe_flag_reg <= 4'd0;
      test_mode_reg <= 1'b0;
      observe_select_reg <= `PG_OBSERVE_ALU;
    end else begin
      test_mode_reg <= (state_reg != ST_IDLE) && (state_reg != ST_WRITE) && !write_start;
      if (!hold) begin
        issue_valid_reg <= valid_next;
        acc_load_reg <= advance && is_mac_session && pattern_acc_load;
        observe_flag_reg <= {observe_flag_reg[2:0], flag_next};
      end
      if (state_reg == ST_SETUP) begin
        observe_select_reg <= is_operator ? {1'b0, operator} :
            (operand ? `PG_OBSERVE_OPERAND_B : `PG_OBSERVE_OPERAND_A);
      end
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      issue_slot_reg <= slot_next;
      issue_imm_reg <= imm_next;
      issue_use_a_reg <= use_a_next;
      issue_use_b_reg <= use_b_next;
      issue_forward_a_reg <= forward_a_next;
      issue_forward_b_reg <= forward_b_next;
      operand_a_reg <= operand_a_next;
      operand_b_reg <= operand_b_next;
      acc_value_reg <= pattern_acc_value;
    end
  end

  assign test_mode = test_mode_reg;
  assign issue_valid = issue_valid_reg;
  assign issue_slot = issue_slot_reg;
  assign issue_imm = issue_imm_reg;
  assign issue_use_a = issue_use_a_reg;
  assign issue_use_b = issue_use_b_reg;
  assign issue_forward_a = issue_forward_a_reg;
  assign issue_forward_b = issue_forward_b_reg;
  assign test_operand_a = operand_a_reg;
  assign test_operand_b = operand_b_reg;
  assign test_acc_load = acc_load_reg;
  assign test_acc_value = acc_value_reg;
  assign test_observe_select = observe_select_reg;

  // one signature register per unit
  wire [`PG_MISR_W-1:0] expected;
  wire [NU*`PG_MISR_W-1:0] signature;
  wire observe_flag = is_mac_session ? observe_flag_reg[3] : observe_flag_reg[2];
  wire [NU-1:0] mismatch;

  pg_selftest_signatures u_signatures (
      .session  (session_reg),
      .signature(expected)
  );

  generate
    for (u = 0; u < NU; u = u + 1) begin : g_misr
      pg_misr u_misr (
          .clk(clk),
          .rst_n(rst_n),
          .clear(state_reg == ST_SETUP),
          .enable(test_observe_valid[u] && observe_flag && taking_part[u]),
          .in(test_observe_value[u*`PG_MISR_W+:`PG_MISR_W]),
          .signature(signature[u*`PG_MISR_W+:`PG_MISR_W])
      );

      assign mismatch[u] = taking_part[u] && (signature[u*`PG_MISR_W+:`PG_MISR_W] != expected);
    end
  endgenerate

  // diagnosis
  reg [NU*2-1:0] fmap_mux_reg;
  reg [NU*NU*4-1:0] fmap_path_reg;
  wire checking = (state_reg == ST_CHECK) && !skip_session;
  integer consumer;
  wire [31:0] operator_index = {30'd0, operator};
  wire [31:0] producer_index = {29'd0, producer};

  always @(posedge clk) begin
    if (!rst_n || (state_reg == ST_IDLE && start)) begin
      fmap_op_reg   <= {(NU * 3) {1'b0}};
      fmap_mux_reg  <= {(NU * 2) {1'b0}};
      fmap_path_reg <= {(NU * NU * 4) {1'b0}};
    end else if (checking) begin
      for (consumer = 0; consumer < NU; consumer = consumer + 1) begin
        if (is_operator) begin
          fmap_op_reg[consumer*3+operator_index] <= mismatch[consumer];
        end
        if (is_mux) begin
          fmap_mux_reg[consumer*2+operand] <= mismatch[consumer];
        end
        if (is_path) begin
          fmap_path_reg[((2*consumer+operand)*NU+producer_index)*2+path] <= mismatch[consumer];
        end
      end
    end
  end

  assign fmap_op   = fmap_op_reg;
  assign fmap_mux  = fmap_mux_reg;
  assign fmap_path = fmap_path_reg;

  // fault-map words, defect record and guard accesses
  pg_selftest_bus #(
      .CORE_ID  (CORE_ID),
      .NUM_UNITS(NUM_UNITS),
      .UNIT_OPS (UNIT_OPS)
  ) u_bus (
      .clk             (clk),
      .rst_n           (rst_n),
      .diag_start      (write_start),
      .diag_done       (bus_done),
      .diag_ok         (bus_ok),
      .guard_start     (guard_start),
      .guard_done      (bus_guard_done),
      .guard_pass      (bus_guard_pass),
      .fmap_op         (fmap_op_reg),
      .fmap_mux        (fmap_mux_reg),
      .fmap_path       (fmap_path_reg),
      .cycles          (cycles_reg),
      .m_test_req_valid(m_test_req_valid),
      .m_test_req_ready(m_test_req_ready),
      .m_test_req_addr (m_test_req_addr),
      .m_test_req_write(m_test_req_write),
      .m_test_req_len  (m_test_req_len),
      .m_test_req_last (m_test_req_last),
      .m_test_req_wdata(m_test_req_wdata),
      .m_test_req_wstrb(m_test_req_wstrb),
      .m_test_rsp_valid(m_test_rsp_valid),
      .m_test_rsp_ready(m_test_rsp_ready),
      .m_test_rsp_rdata(m_test_rsp_rdata),
      .m_test_rsp_err  (m_test_rsp_err),
      .m_test_rsp_last (m_test_rsp_last)
  );

  // diag_done stays until the next start
  reg diag_done_reg;
  reg guard_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diag_done_reg  <= 1'b0;
      guard_pass_reg <= 1'b0;
    end else begin
      if (state_reg == ST_IDLE && start) begin
        diag_done_reg <= 1'b0;
      end else if (state_reg == ST_WRITE && bus_done) begin
        diag_done_reg <= bus_ok;
      end
      if (guard_start) begin
        guard_pass_reg <= 1'b0;
      end else if (bus_guard_done) begin
        guard_pass_reg <= bus_guard_pass;
      end
    end
  end

  assign busy = state_reg != ST_IDLE;
  assign done = done_reg;
  assign diag_done = diag_done_reg;
  assign cycles = cycles_reg;
  assign guard_done = bus_guard_done;
  assign guard_port_pass = guard_pass_reg;

endmodule
