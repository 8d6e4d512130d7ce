`include "pg_defs.vh"

module pg_selftest_bus #(
    parameter CORE_ID = 0,
    parameter NUM_UNITS = 6,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input wire clk,
    input wire rst_n,
    input wire diag_start,
    output wire diag_done,
    output wire diag_ok,
    input wire guard_start,
    output wire guard_done,
    output wire guard_pass,
    input wire [NUM_UNITS*3-1:0] fmap_op,
    input wire [NUM_UNITS*2-1:0] fmap_mux,
    input wire [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    input wire [31:0] cycles,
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
    // single-beat accesses only, so the last flag carries nothing new
    // verilator lint_off UNUSEDSIGNAL
    input wire m_test_rsp_last
    // verilator lint_on UNUSEDSIGNAL
);

  localparam NU = NUM_UNITS;
  localparam STEP_W = 5;
  localparam integer REGISTER_WORDS = 2 + NU;
  localparam [STEP_W-1:0] REGISTER_STEPS = REGISTER_WORDS[STEP_W-1:0];
  localparam [STEP_W-1:0] DIAG_LAST = REGISTER_STEPS + 5'd12;
  localparam [STEP_W-1:0] GUARD_LAST = 5'd4;

  localparam integer CORE_INDEX = CORE_ID;
  localparam [31:0] CORE_OFFSET = CORE_INDEX << `PG_WINDOW_SHIFT;
  localparam [31:0] REPAIR_BLOCK = `PG_ADDR_CSR_BASE + {16'd0, `PG_REG_REPAIR_BASE} +
      CORE_INDEX * {16'd0, `PG_REG_REPAIR_STRIDE};
  localparam [31:0] RECORD_BASE = `PG_ADDR_DTCM_BASE + CORE_OFFSET + {16'd0, `PG_DEFECT_BASE};
  localparam [31:0] BUNDLE_ZERO = `PG_ADDR_PTCM_BASE + CORE_OFFSET;
  localparam [31:0] MARKER = `PG_RECORD_MARKER_BASE + CORE_INDEX;
  localparam [31:0] MARKER_ADDRESS = RECORD_BASE + {24'd0, `PG_RECORD_MARKER};
  localparam [31:0] KEY_ADDRESS = REPAIR_BLOCK + {24'd0, `PG_REP_KEY};

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQUEST = 2'd1;
  localparam [STATE_W-1:0] ST_RESPONSE = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg guard_reg;
  reg [STEP_W-1:0] step_reg;
  reg finish_reg;
  reg ok_reg;

  // fault-map words in register layout
  wire [8*32-1:0] path_word;
  wire [NU-1:0] mux_healthy;
  wire [NU-1:0] has_alu;
  wire [NU-1:0] has_shift;
  wire [NU-1:0] has_mac;

  genvar c;
  genvar k;
  genvar p;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_path_word
      if (c < NU) begin : g_unit
        for (k = 0; k < 2; k = k + 1) begin : g_operand
          for (p = 0; p < 8; p = p + 1) begin : g_producer
            if (p < NU) begin : g_present
              assign path_word[c*32+16*k+2*p+:2] = fmap_path[((2*c+k)*NU+p)*2+:2];
            end else begin : g_absent
              assign path_word[c*32+16*k+2*p+:2] = 2'b00;
            end
          end
        end

        assign mux_healthy[c] = !fmap_mux[2*c] && !fmap_mux[2*c+1];
        assign has_alu[c] = UNIT_OPS[c*`PG_OPS_W+`PG_OPS_ALU] && !fmap_op[3*c+`PG_OPERATOR_ALU];
        assign has_shift[c] = UNIT_OPS[c*`PG_OPS_W+`PG_OPS_SHIFT] && !fmap_op[3*c+`PG_OPERATOR_SHIFT];
        assign has_mac[c] = UNIT_OPS[c*`PG_OPS_W+`PG_OPS_MAC] && !fmap_op[3*c+`PG_OPERATOR_MAC];
      end else begin : g_no_unit
        assign path_word[c*32+:32] = 32'd0;
      end
    end
  endgenerate

  // class health, and diag_done as the record's snapshot of DEFECT
  wire [31:0] defect_word;

  assign defect_word[`PG_DEFECT_CLASS_ALU] = |(has_alu & mux_healthy);
  assign defect_word[`PG_DEFECT_CLASS_SHIFT] = |(has_shift & mux_healthy);
  assign defect_word[`PG_DEFECT_CLASS_MAC] = |(has_mac & mux_healthy);
  assign defect_word[`PG_DEFECT_CLASS_MEM] = |mux_healthy[NU-1:NU-2];
  assign defect_word[7:4] = 4'd0;
  assign defect_word[`PG_DEFECT_DIAG_DONE] = 1'b1;
  assign defect_word[31:9] = 23'd0;

  // the access of each step
  reg [31:0] address;
  reg [31:0] data;
  reg write;
  reg check;
  wire [STEP_W-1:0] record_step = step_reg - REGISTER_STEPS;
  wire [2:0] register_path = step_reg[2:0] - 3'd2;
  wire [2:0] record_path = record_step[2:0] - 3'd3;

  always @* begin
    address = 32'd0;
    data = 32'd0;
    write = 1'b1;
    check = 1'b0;
    if (guard_reg) begin
      case (step_reg)
        5'd0: begin
          address = MARKER_ADDRESS;
          data = MARKER;
        end
        5'd1: begin
          address = MARKER_ADDRESS;
          data = MARKER;
          write = 1'b0;
          check = 1'b1;
        end
        5'd2: begin
          address = BUNDLE_ZERO;
          write   = 1'b0;
        end
        5'd3: begin
          address = KEY_ADDRESS;
          data = `PG_KEY_FIRST;
        end
        default: begin
          address = KEY_ADDRESS;
          data = `PG_KEY_SECOND;
        end
      endcase
    end else if (step_reg < REGISTER_STEPS) begin
      address = REPAIR_BLOCK + {25'd0, step_reg, 2'b00};
      if (step_reg == 5'd0) begin
        data = {{(32 - 3 * NU) {1'b0}}, fmap_op};
      end else if (step_reg == 5'd1) begin
        data = {{(32 - 2 * NU) {1'b0}}, fmap_mux};
      end else begin
        data = path_word[register_path*32+:32];
      end
    end else begin
      address = RECORD_BASE + 32'd4 + {25'd0, record_step, 2'b00};
      case (record_step)
        5'd0: data = defect_word;
        5'd1: data = {{(32 - 3 * NU) {1'b0}}, fmap_op};
        5'd2: data = {{(32 - 2 * NU) {1'b0}}, fmap_mux};
        5'd11: data = cycles;
        5'd12: begin
          address = MARKER_ADDRESS;
          data = MARKER;
        end
        default: data = path_word[record_path*32+:32];
      endcase
    end
  end

  // one access at a time, each answered before the next
  wire request_taken = (state_reg == ST_REQUEST) && m_test_req_ready;
  wire response = (state_reg == ST_RESPONSE) && m_test_rsp_valid;
  wire [31:0] read_word = m_test_rsp_rdata[address[3:2]*32+:32];
  wire answer_good = (m_test_rsp_err == `PG_RSP_OKAY) && (!check || (read_word == data));
  wire last_step = step_reg == (guard_reg ? GUARD_LAST : DIAG_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      guard_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      finish_reg <= 1'b0;
      ok_reg <= 1'b0;
    end else begin
      finish_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (diag_start || guard_start) begin
            state_reg <= ST_REQUEST;
            guard_reg <= !diag_start;
            step_reg  <= {STEP_W{1'b0}};
          end
        end
        ST_REQUEST: begin
          if (request_taken) begin
            state_reg <= ST_RESPONSE;
          end
        end
        ST_RESPONSE: begin
          if (response) begin
            if (!answer_good || last_step) begin
              state_reg  <= ST_IDLE;
              finish_reg <= 1'b1;
              ok_reg     <= answer_good;
            end else begin
              state_reg <= ST_REQUEST;
              step_reg  <= step_reg + 1'b1;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign diag_done = finish_reg && !guard_reg;
  assign diag_ok = ok_reg;
  assign guard_done = finish_reg && guard_reg;
  assign guard_pass = ok_reg;

  assign m_test_req_valid = state_reg == ST_REQUEST;
  assign m_test_req_addr = address;
  assign m_test_req_write = write;
  assign m_test_req_len = {`PG_BUS_LEN_W{1'b0}};
  assign m_test_req_last = 1'b1;
  assign m_test_req_wdata = {(`PG_BUS_DW / 32) {data}};
  assign m_test_req_wstrb = write ? ({{(`PG_BUS_SW - 4) {1'b0}}, 4'hF} << address[3:0]) :
      {`PG_BUS_SW{1'b0}};
  assign m_test_rsp_ready = state_reg == ST_RESPONSE;

endmodule
