`include "pg_defs.vh"

module pg_tap #(
    parameter DEBUG_DR_W = `PG_DBG_DR_W
) (
    input  wire                  jtag_tck,
    input  wire                  jtag_trst_n,
    input  wire                  jtag_tms,
    input  wire                  jtag_tdi,
    output wire                  jtag_tdo,
    output wire                  dbg_capture,
    output wire                  dbg_update,
    input  wire [DEBUG_DR_W-1:0] dbg_capture_data,
    output wire [DEBUG_DR_W-1:0] dbg_shift_data
);

  localparam IDCODE_W = 32;
  localparam STATE_W = 4;

  localparam [STATE_W-1:0] TEST_LOGIC_RESET = 4'd0;
  localparam [STATE_W-1:0] RUN_TEST_IDLE = 4'd1;
  localparam [STATE_W-1:0] SELECT_DR = 4'd2;
  localparam [STATE_W-1:0] CAPTURE_DR = 4'd3;
  localparam [STATE_W-1:0] SHIFT_DR = 4'd4;
  localparam [STATE_W-1:0] EXIT1_DR = 4'd5;
  localparam [STATE_W-1:0] PAUSE_DR = 4'd6;
  localparam [STATE_W-1:0] EXIT2_DR = 4'd7;
  localparam [STATE_W-1:0] UPDATE_DR = 4'd8;
  localparam [STATE_W-1:0] SELECT_IR = 4'd9;
  localparam [STATE_W-1:0] CAPTURE_IR = 4'd10;
  localparam [STATE_W-1:0] SHIFT_IR = 4'd11;
  localparam [STATE_W-1:0] EXIT1_IR = 4'd12;
  localparam [STATE_W-1:0] PAUSE_IR = 4'd13;
  localparam [STATE_W-1:0] EXIT2_IR = 4'd14;
  localparam [STATE_W-1:0] UPDATE_IR = 4'd15;

  // the two low bits of a captured IR read 01, as IEEE 1149.1 requires
  localparam [`PG_IR_W-1:0] IR_CAPTURE = 4'b0001;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    case (state_reg)
      TEST_LOGIC_RESET: state_next = jtag_tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = jtag_tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_next = jtag_tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_next = jtag_tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = jtag_tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = jtag_tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = jtag_tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = jtag_tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = jtag_tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_next = jtag_tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = jtag_tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = jtag_tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = jtag_tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = jtag_tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = jtag_tms ? UPDATE_IR : SHIFT_IR;
      default:          state_next = jtag_tms ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  end

  // jtag_trst_n is the one asynchronous reset in the design. A probe may
  // assert it with TCK stopped, and the TAP must still reach
  // Test-Logic-Reset. Its release is not synchronized to TCK. That is safe
  // because TMS is high while TRST is released, and a TAP in
  // Test-Logic-Reset with TMS high stays there.
  always @(posedge jtag_tck or negedge jtag_trst_n) begin
    if (!jtag_trst_n) begin
      state_reg <= TEST_LOGIC_RESET;
    end else begin
      state_reg <= state_next;
    end
  end

  // instruction register
  reg [`PG_IR_W-1:0] ir_reg;
  reg [`PG_IR_W-1:0] ir_shift_reg;

  always @(posedge jtag_tck or negedge jtag_trst_n) begin
    if (!jtag_trst_n) begin
      ir_reg <= `PG_IR_IDCODE;
    end else if (state_reg == TEST_LOGIC_RESET) begin
      ir_reg <= `PG_IR_IDCODE;
    end else if (state_reg == UPDATE_IR) begin
      ir_reg <= ir_shift_reg;
    end
  end

  always @(posedge jtag_tck) begin
    if (state_reg == CAPTURE_IR) begin
      ir_shift_reg <= IR_CAPTURE;
    end else if (state_reg == SHIFT_IR) begin
      ir_shift_reg <= {jtag_tdi, ir_shift_reg[`PG_IR_W-1:1]};
    end
  end

  // every other code selects BYPASS
  wire idcode_selected = (ir_reg == `PG_IR_IDCODE);
  wire debug_selected = (ir_reg == `PG_IR_DEBUG);

  // data registers
  reg bypass_reg;
  reg [IDCODE_W-1:0] idcode_shift_reg;
  reg [DEBUG_DR_W-1:0] debug_shift_reg;

  always @(posedge jtag_tck) begin
    if (state_reg == CAPTURE_DR) begin
      bypass_reg       <= 1'b0;
      idcode_shift_reg <= `PG_IDCODE;
      if (debug_selected) begin
        debug_shift_reg <= dbg_capture_data;
      end
    end else if (state_reg == SHIFT_DR) begin
      bypass_reg       <= jtag_tdi;
      idcode_shift_reg <= {jtag_tdi, idcode_shift_reg[IDCODE_W-1:1]};
      if (debug_selected) begin
        debug_shift_reg <= {jtag_tdi, debug_shift_reg[DEBUG_DR_W-1:1]};
      end
    end
  end

  // TDO changes on the falling edge, half a TCK period after the shift
  wire dr_out = idcode_selected ? idcode_shift_reg[0] : debug_selected ? debug_shift_reg[0] : bypass_reg;
  wire tdo_next = (state_reg == SHIFT_IR) ? ir_shift_reg[0] : (state_reg == SHIFT_DR) ? dr_out : 1'b0;
  reg tdo_reg;

  always @(negedge jtag_tck or negedge jtag_trst_n) begin
    if (!jtag_trst_n) begin
      tdo_reg <= 1'b0;
    end else begin
      tdo_reg <= tdo_next;
    end
  end

  assign jtag_tdo = tdo_reg;
  assign dbg_capture = debug_selected & (state_reg == CAPTURE_DR);
  assign dbg_update = debug_selected & (state_reg == UPDATE_DR);
  assign dbg_shift_data = debug_shift_reg;

endmodule
