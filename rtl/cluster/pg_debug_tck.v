`include "pg_defs.vh"

module pg_debug_tck #(
    parameter NUM_CORES = 4
) (
    input  wire                    jtag_tck,
    input  wire                    jtag_trst_n,
    input  wire                    dbg_capture,
    input  wire                    dbg_update,
    input  wire [`PG_DBG_DR_W-1:0] dbg_shift_data,
    output wire [`PG_DBG_DR_W-1:0] dbg_capture_data,
    output wire                    command_req,
    output wire [             3:0] command_op,
    output wire [            31:0] command_addr,
    output wire [            31:0] command_data,
    input  wire                    command_ack,
    input  wire                    clock_ready,
    input  wire [             3:0] result_op,
    input  wire [             1:0] result_status,
    input  wire [            31:0] result_data,
    input  wire [   NUM_CORES-1:0] clock_halted
);

  localparam MAX_CORES = 8;
  localparam SYNC_W = NUM_CORES + 2;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] T_IDLE = 2'd0;
  localparam [STATE_W-1:0] T_REQUEST = 2'd1;
  localparam [STATE_W-1:0] T_RELEASE = 2'd2;

  reg  [  STATE_W-1:0] state_reg;
  reg                  req_reg;
  reg                  capture_busy_reg;
  reg  [          3:0] last_op_reg;
  reg  [          1:0] last_status_reg;
  reg  [         31:0] last_result_reg;
  reg  [          3:0] command_op_reg;
  reg  [         31:0] command_addr_reg;
  reg  [         31:0] command_data_reg;
  reg  [MAX_CORES-1:0] halted_field;

  wire [   SYNC_W-1:0] sync_out;
  wire                 ack_sync;
  wire                 ready_sync;
  wire [NUM_CORES-1:0] halted_sync;
  wire                 busy;
  wire                 start;

  // acknowledge, clock side ready and halted flags
  // The acknowledge resets high, so that after jtag_trst_n the TCK side
  // waits until it has seen the clock side drop an acknowledge still owed
  // to an aborted handshake.
  pg_sync_async_reset #(
      .WIDTH      (SYNC_W),
      .RESET_VALUE({{NUM_CORES{1'b0}}, 2'b01})
  ) u_sync (
      .clk     (jtag_tck),
      .arst_n  (jtag_trst_n),
      .async_in({clock_halted, clock_ready, command_ack}),
      .sync_out(sync_out)
  );

  assign ack_sync = sync_out[0];
  assign ready_sync = sync_out[1];
  assign halted_sync = sync_out[SYNC_W-1:2];

  assign busy = (state_reg != T_IDLE) || !ready_sync;
  assign start = dbg_update && !capture_busy_reg && (state_reg == T_IDLE) &&
      (dbg_shift_data[`PG_DBG_OP] != `PG_DBG_OP_NOP);

  // four-phase handshake
  always @(posedge jtag_tck or negedge jtag_trst_n) begin
    if (!jtag_trst_n) begin
      state_reg        <= T_RELEASE;
      req_reg          <= 1'b0;
      capture_busy_reg <= 1'b1;
      last_op_reg      <= `PG_DBG_OP_NOP;
      last_status_reg  <= `PG_DBG_OK;
      last_result_reg  <= 32'd0;
    end else begin
      // one command per capture that reported a free module
      if (dbg_capture) begin
        capture_busy_reg <= busy;
      end else if (dbg_update) begin
        capture_busy_reg <= 1'b1;
      end

      case (state_reg)
        T_IDLE: begin
          if (start) begin
            state_reg <= T_REQUEST;
            req_reg   <= 1'b1;
          end
        end
        T_REQUEST: begin
          if (ack_sync) begin
            state_reg       <= T_RELEASE;
            req_reg         <= 1'b0;
            last_op_reg     <= result_op;
            last_status_reg <= result_status;
            last_result_reg <= result_data;
          end
        end
        T_RELEASE: begin
          if (!ack_sync) begin
            state_reg <= T_IDLE;
          end
        end
        default: begin
          state_reg <= T_RELEASE;
          req_reg   <= 1'b0;
        end
      endcase
    end
  end

  // The command is not reset, so jtag_trst_n never changes it while the
  // clock side may be taking it. It is written only with the request.
  always @(posedge jtag_tck) begin
    if (start) begin
      command_op_reg   <= dbg_shift_data[`PG_DBG_OP];
      command_addr_reg <= dbg_shift_data[`PG_DBG_ADDR];
      command_data_reg <= dbg_shift_data[`PG_DBG_DATA];
    end
  end

  // capture word
  always @(*) begin
    halted_field = {MAX_CORES{1'b0}};
    halted_field[NUM_CORES-1:0] = halted_sync;
  end

  assign dbg_capture_data = {
    last_op_reg,
    22'd0,
    halted_field,
    busy ? `PG_DBG_BUSY : last_status_reg,
    busy ? 32'd0 : last_result_reg
  };

  assign command_req = req_reg;
  assign command_op = command_op_reg;
  assign command_addr = command_addr_reg;
  assign command_data = command_data_reg;

endmodule
