`include "pg_defs.vh"

// both sides of the debug crossing of one core, with clk and TCK made from the formal time
// step. Each clock changes level after a free number of steps between its half-period limits,
// so the two run at any phase and with jitter. The TAP is replaced by free capture, update and
// shift inputs, the core stays running, and the crossbar takes a request at once and answers
// within RSP_WAIT clk cycles. CHECK 0 one response per request and a result held until the
// TCK side takes it, with rst_n asserted again at any clk edge, 1 covers. The progress bounds
// are proved on each side alone, in pg_debug_side_formal
module pg_debug_formal #(
    parameter int CLK_HALF_MIN = 2,
    parameter int CLK_HALF_MAX = 2,
    parameter int TCK_HALF_MIN = 8,
    parameter int TCK_HALF_MAX = 8,
    parameter int RSP_WAIT = 2,
    parameter int CHECK = 0
) (
    (* gclk *) input logic step,
    input logic clk_change,
    input logic tck_change,
    input logic rst_assert,
    input logic dbg_capture,
    input logic dbg_update,
    input logic [`PG_DBG_DR_W-1:0] dbg_shift_data,
    input logic boot_running,
    input logic [`PG_STATE_W-1:0] core_state,
    input logic [1:0] dbg_halt_reason,
    input logic [1:0] dbg_bp_hit,
    input logic [`PG_PC_W-1:0] dbg_pc,
    input logic dbg_reg_done,
    input logic dbg_reg_error,
    input logic [31:0] dbg_reg_rdata,
    input logic host_run,
    input logic m_rsp_valid,
    input logic [`PG_BUS_DW-1:0] m_rsp_rdata,
    input logic [1:0] m_rsp_err
);

  // clocks

  logic clk = 1'b0;
  logic jtag_tck = 1'b0;
  logic [3:0] clk_count = '0;
  logic [3:0] tck_count = '0;
  logic clk_toggle;
  logic tck_toggle;

  assign clk_toggle = int'(clk_count) + 1 >= CLK_HALF_MAX ||
      (int'(clk_count) + 1 >= CLK_HALF_MIN && clk_change);
  assign tck_toggle = int'(tck_count) + 1 >= TCK_HALF_MAX ||
      (int'(tck_count) + 1 >= TCK_HALF_MIN && tck_change);

  always @(posedge step) begin
    clk_count <= clk_toggle ? '0 : clk_count + 4'd1;
    tck_count <= tck_toggle ? '0 : tck_count + 4'd1;
    if (clk_toggle) clk <= !clk;
    if (tck_toggle) jtag_tck <= !jtag_tck;
  end

  // resets: rst_n over the first clk edge and, in the checks, over any later one, jtag_trst_n
  // in the first step only
  logic rst_n = 1'b0;
  logic jtag_trst_n = 1'b0;

  always @(posedge step) begin
    jtag_trst_n <= 1'b1;
    if (clk_toggle && clk) rst_n <= !(CHECK == 0 && rst_assert);
  end

  // the two sides

  logic command_req;
  logic [3:0] command_op;
  logic [31:0] command_addr;
  logic [31:0] command_data;
  logic command_ack;
  logic clock_ready;
  logic [3:0] result_op;
  logic [1:0] result_status;
  logic [31:0] result_data;
  logic [0:0] clock_halted;
  logic [`PG_DBG_DR_W-1:0] dbg_capture_data;

  pg_debug_tck #(
      .NUM_CORES(1)
  ) tck_side (
      .jtag_tck        (jtag_tck),
      .jtag_trst_n     (jtag_trst_n),
      .dbg_capture     (dbg_capture),
      .dbg_update      (dbg_update),
      .dbg_shift_data  (dbg_shift_data),
      .dbg_capture_data(dbg_capture_data),
      .command_req     (command_req),
      .command_op      (command_op),
      .command_addr    (command_addr),
      .command_data    (command_data),
      .command_ack     (command_ack),
      .clock_ready     (clock_ready),
      .result_op       (result_op),
      .result_status   (result_status),
      .result_data     (result_data),
      .clock_halted    (clock_halted)
  );

  logic [0:0] dbg_halt_req;
  logic [0:0] dbg_resume;
  logic [0:0] dbg_step;
  logic [`PG_NUM_BREAKPOINTS-1:0] dbg_bp_enable;
  logic [`PG_NUM_BREAKPOINTS*`PG_PC_W-1:0] dbg_bp_addr;
  logic [0:0] dbg_reg_valid;
  logic [0:0] dbg_reg_write;
  logic [`PG_DBG_SPACE_W-1:0] dbg_reg_space;
  logic [5:0] dbg_reg_index;
  logic [31:0] dbg_reg_wdata;
  logic m_req_valid;
  logic [`PG_BUS_AW-1:0] m_req_addr;
  logic m_req_write;
  logic [`PG_BUS_LEN_W-1:0] m_req_len;
  logic m_req_last;
  logic [`PG_BUS_DW-1:0] m_req_wdata;
  logic [`PG_BUS_SW-1:0] m_req_wstrb;
  logic m_rsp_ready;

  pg_debug #(
      .NUM_CORES(1)
  ) clk_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .jtag_trst_n    (jtag_trst_n),
      .command_req    (command_req),
      .command_op     (command_op),
      .command_addr   (command_addr),
      .command_data   (command_data),
      .command_ack    (command_ack),
      .clock_ready    (clock_ready),
      .result_op      (result_op),
      .result_status  (result_status),
      .result_data    (result_data),
      .clock_halted   (clock_halted),
      .boot_running   (boot_running),
      .core_state     (core_state),
      .core_running   (1'b1),
      .core_halted    (1'b0),
      .host_run       (host_run),
      .debug_hold     (),
      .dbg_halt_req   (dbg_halt_req),
      .dbg_resume     (dbg_resume),
      .dbg_step       (dbg_step),
      .dbg_bp_enable  (dbg_bp_enable),
      .dbg_bp_addr    (dbg_bp_addr),
      .dbg_halt_reason(dbg_halt_reason),
      .dbg_bp_hit     (dbg_bp_hit),
      .dbg_pc         (dbg_pc),
      .dbg_reg_valid  (dbg_reg_valid),
      .dbg_reg_write  (dbg_reg_write),
      .dbg_reg_space  (dbg_reg_space),
      .dbg_reg_index  (dbg_reg_index),
      .dbg_reg_wdata  (dbg_reg_wdata),
      .dbg_reg_done   (dbg_reg_done),
      .dbg_reg_error  (dbg_reg_error),
      .dbg_reg_rdata  (dbg_reg_rdata),
      .m_req_valid    (m_req_valid),
      .m_req_ready    (1'b1),
      .m_req_addr     (m_req_addr),
      .m_req_write    (m_req_write),
      .m_req_len      (m_req_len),
      .m_req_last     (m_req_last),
      .m_req_wdata    (m_req_wdata),
      .m_req_wstrb    (m_req_wstrb),
      .m_rsp_valid    (m_rsp_valid),
      .m_rsp_ready    (m_rsp_ready),
      .m_rsp_rdata    (m_rsp_rdata),
      .m_rsp_err      (m_rsp_err),
      .m_rsp_last     (1'b1)
  );

  // the TAP never captures and updates in one cycle, and the crossbar answers a request it
  // took within RSP_WAIT clk cycles
  logic clk_rise;
  logic [1:0] owed = '0;
  logic [3:0] owed_wait = '0;

  always @(posedge step) begin
    assume (!(dbg_capture && dbg_update));
    if (m_rsp_valid) assume (owed != 0);
    if (owed != 0 && int'(owed_wait) >= RSP_WAIT) assume (m_rsp_valid);
    if (clk_rise && rst_n) begin
      owed <= owed + 2'(m_req_valid) - 2'(m_rsp_valid && m_rsp_ready);
      owed_wait <= (owed != 0 && !(m_rsp_valid && m_rsp_ready)) ? owed_wait + 4'd1 : '0;
    end
    if (clk_rise && !rst_n) owed <= '0;
  end

  // requests and responses seen between steps

  logic req_seen = 1'b0;
  logic req_rose;
  logic req_fell;
  logic finished;
  logic result_owed = 1'b0;
  logic [37:0] result_before;
  logic [1:0] finishes = '0;
  logic [1:0] accesses = '0;
  logic releasing = 1'b0;
  logic [3:0] op_sent;
  logic tck_free;

  assign req_rose = command_req && !req_seen;
  assign req_fell = !command_req && req_seen;
  assign clk_rise = clk_toggle && !clk;
  assign finished = clk_rise && rst_n && clk_side.finish;
  assign tck_free = tck_side.state_reg == 2'd0 && tck_side.ready_sync;

  always @(posedge step) begin
    req_seen <= command_req;
    result_owed <= (result_owed || command_ack) && command_req;
    result_before <= {result_op, result_status, result_data};
    if (req_rose) accesses <= '0;
    else if (clk_rise && rst_n && m_req_valid && accesses != 2'd3) accesses <= accesses + 2'd1;
    if (req_rose) begin
      finishes <= 2'(finished);
      op_sent <= command_op;
    end else if (finished && finishes != 2'd3) begin
      finishes <= finishes + 2'd1;
    end
    if (req_fell) releasing <= 1'b1;
    else if (tck_free) releasing <= 1'b0;
  end

  // properties

  always @(posedge step) begin
    if (CHECK == 0 && jtag_trst_n) begin
      assert (finishes <= 2'd1);
      assert (accesses <= 2'd1);
      if (req_fell) assert (finishes == 2'd1);
      if (req_fell) assert (result_op == op_sent);
      if (!command_req && !releasing) assert (!finished);
      if (result_owed) assert ({result_op, result_status, result_data} == result_before);
    end
    if (CHECK == 1) begin
      cover (req_fell && op_sent == `PG_DBG_OP_MEM_READ);
      cover (req_fell && op_sent == `PG_DBG_OP_MEM_WRITE && accesses == 2'd1);
      cover (req_fell && op_sent == `PG_DBG_OP_STATUS);
    end
  end

endmodule
