`include "pg_defs.vh"

// progress of each side of the debug crossing on its own clock, with the other side's levels
// as free inputs that follow the four-phase handshake. SIDE 0 is the clk side, with a
// crossbar that answers within RSP_WAIT cycles and a running core, SIDE 1 the TCK side.
// SIDE 2 is the clk side with two cores that halt, run and answer register accesses freely,
// a free host run per core and a request that may fall before its acknowledge, as a TAP
// reset drops it, and checks the requests and holds against the host runs.
module pg_debug_side_formal #(
    parameter int SIDE = 0,
    parameter int RSP_WAIT = 2,
    parameter int HOLD_CORES = 2
) (
    input logic clk,
    input logic command_req,
    input logic [3:0] command_op,
    input logic [31:0] command_addr,
    input logic [31:0] command_data,
    input logic command_ack,
    input logic clock_ready,
    input logic [3:0] result_op,
    input logic [1:0] result_status,
    input logic [31:0] result_data,
    input logic dbg_capture,
    input logic dbg_update,
    input logic [`PG_DBG_DR_W-1:0] dbg_shift_data,
    input logic boot_running,
    input logic [`PG_STATE_W-1:0] core_state,
    input logic m_rsp_valid,
    input logic [`PG_BUS_DW-1:0] m_rsp_rdata,
    input logic [1:0] m_rsp_err,
    input logic [HOLD_CORES-1:0] host_run,
    input logic [HOLD_CORES*`PG_STATE_W-1:0] hold_state,
    input logic [HOLD_CORES-1:0] core_leave,
    input logic [HOLD_CORES-1:0] core_stop,
    input logic [HOLD_CORES-1:0] reg_done,
    input logic [HOLD_CORES-1:0] reg_error
);

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  logic [7:0] wait_reg = '0;
  logic [7:0] free_wait_reg = '0;

  generate
    if (SIDE == 0) begin : g_clk
      logic ack;
      logic ready;
      logic [3:0] op;
      logic [1:0] status;
      logic [31:0] data;
      logic [0:0] halted;
      logic m_req_valid;
      logic m_rsp_ready;

      pg_debug #(
          .NUM_CORES(1)
      ) dut (
          .clk            (clk),
          .rst_n          (started),
          .jtag_trst_n    (started),
          .command_req    (command_req),
          .command_op     (command_op),
          .command_addr   (command_addr),
          .command_data   (command_data),
          .command_ack    (ack),
          .clock_ready    (ready),
          .result_op      (op),
          .result_status  (status),
          .result_data    (data),
          .clock_halted   (halted),
          .boot_running   (boot_running),
          .core_state     (core_state),
          .core_running   (1'b1),
          .core_halted    (1'b0),
          .host_run       (host_run[0]),
          .debug_hold     (),
          .dbg_halt_req   (),
          .dbg_resume     (),
          .dbg_step       (),
          .dbg_bp_enable  (),
          .dbg_bp_addr    (),
          .dbg_halt_reason(2'd0),
          .dbg_bp_hit     (2'd0),
          .dbg_pc         ('0),
          .dbg_reg_valid  (),
          .dbg_reg_write  (),
          .dbg_reg_space  (),
          .dbg_reg_index  (),
          .dbg_reg_wdata  (),
          .dbg_reg_done   (1'b0),
          .dbg_reg_error  (1'b0),
          .dbg_reg_rdata  ('0),
          .m_req_valid    (m_req_valid),
          .m_req_ready    (1'b1),
          .m_req_addr     (),
          .m_req_write    (),
          .m_req_len      (),
          .m_req_last     (),
          .m_req_wdata    (),
          .m_req_wstrb    (),
          .m_rsp_valid    (m_rsp_valid),
          .m_rsp_ready    (m_rsp_ready),
          .m_rsp_rdata    (m_rsp_rdata),
          .m_rsp_err      (m_rsp_err),
          .m_rsp_last     (1'b1)
      );

      // the TCK side raises a request only after a ready seen since its last request fell, with
      // no acknowledge, and holds it and its command until the acknowledge
      logic ready_seen = 1'b0;
      logic ack_seen = 1'b0;
      logic req_before = 1'b0;
      logic [3:0] op_before;
      logic [31:0] addr_before;
      logic [1:0] owed = '0;
      logic [3:0] owed_wait = '0;

      always @(posedge clk) begin
        req_before <= command_req;
        op_before <= command_op;
        addr_before <= command_addr;
        if (command_req != req_before) begin
          ready_seen <= 1'b0;
          ack_seen <= 1'b0;
        end else begin
          if (ready && !command_req) ready_seen <= 1'b1;
          if (ack && command_req) ack_seen <= 1'b1;
        end
        if (started) begin
          owed <= owed + 2'(m_req_valid) - 2'(m_rsp_valid && m_rsp_ready);
          owed_wait <= (owed != 0 && !(m_rsp_valid && m_rsp_ready)) ? owed_wait + 4'd1 : '0;
        end
        // a request in the reset cycle is not modelled
        if (!started) assume (!command_req);
        if (command_req && !req_before) assume (ready_seen && !ack);
        if (!command_req && req_before) assume (ack_seen);
        if (command_req && req_before) assume (command_op == op_before && command_addr == addr_before);
        if (m_rsp_valid) assume (owed != 0);
        if (owed != 0 && int'(owed_wait) >= RSP_WAIT) assume (m_rsp_valid);
      end

      // request up until acknowledge, acknowledge up after the request falls, and the time to
      // ready again, in clk cycles
      always @(posedge clk) begin
        if (!started) begin
          wait_reg <= '0;
          free_wait_reg <= '0;
        end else begin
          wait_reg <= command_req && !ack && wait_reg != 8'hff ? wait_reg + 8'd1 : '0;
          free_wait_reg <= !command_req && !ready && free_wait_reg != 8'hff ? free_wait_reg + 8'd1 : '0;
        end
        if (started) begin
          assert (int'(wait_reg) <= 8 + RSP_WAIT);
          assert (int'(free_wait_reg) <= 6);
        end
      end
    end else if (SIDE == 2) begin : g_hold
      localparam int NC = HOLD_CORES;
      localparam logic [3:0] S_DECODE = 4'd2;
      logic ack;
      logic ready;
      logic [3:0] op;
      logic [1:0] status;
      logic [31:0] data;
      logic [NC-1:0] halted;
      logic [NC-1:0] clock_halted;
      logic [NC-1:0] debug_hold;
      logic [NC-1:0] dbg_resume;
      logic [NC-1:0] dbg_step;
      logic [NC-1:0] dbg_reg_valid;
      logic m_req_valid;
      logic m_rsp_ready;

      pg_debug #(
          .NUM_CORES(NC)
      ) dut (
          .clk            (clk),
          .rst_n          (started),
          .jtag_trst_n    (started),
          .command_req    (command_req),
          .command_op     (command_op),
          .command_addr   (command_addr),
          .command_data   (command_data),
          .command_ack    (ack),
          .clock_ready    (ready),
          .result_op      (op),
          .result_status  (status),
          .result_data    (data),
          .clock_halted   (clock_halted),
          .boot_running   (boot_running),
          .core_state     (hold_state),
          .core_running   (~halted),
          .core_halted    (halted),
          .host_run       (host_run),
          .debug_hold     (debug_hold),
          .dbg_halt_req   (),
          .dbg_resume     (dbg_resume),
          .dbg_step       (dbg_step),
          .dbg_bp_enable  (),
          .dbg_bp_addr    (),
          .dbg_halt_reason('0),
          .dbg_bp_hit     ('0),
          .dbg_pc         ('0),
          .dbg_reg_valid  (dbg_reg_valid),
          .dbg_reg_write  (),
          .dbg_reg_space  (),
          .dbg_reg_index  (),
          .dbg_reg_wdata  (),
          .dbg_reg_done   (reg_done),
          .dbg_reg_error  (reg_error),
          .dbg_reg_rdata  ('0),
          .m_req_valid    (m_req_valid),
          .m_req_ready    (1'b1),
          .m_req_addr     (),
          .m_req_write    (),
          .m_req_len      (),
          .m_req_last     (),
          .m_req_wdata    (),
          .m_req_wstrb    (),
          .m_rsp_valid    (m_rsp_valid),
          .m_rsp_ready    (m_rsp_ready),
          .m_rsp_rdata    (m_rsp_rdata),
          .m_rsp_err      (m_rsp_err),
          .m_rsp_last     (1'b1)
      );

      // The TCK side raises a request only after a ready seen since its last request fell, with
      // no acknowledge, and holds its command while the request is up. The request may fall at
      // any time. A core leaves halted at the edge after a resume or step and at a free edge
      // otherwise, as a start does, halts at a free edge, and answers only a register access
      // that it was given.
      logic ready_seen = 1'b0;
      logic req_before = 1'b0;
      logic [3:0] op_before;
      logic [31:0] addr_before;
      logic [31:0] data_before;
      logic [1:0] owed = '0;
      logic [3:0] owed_wait = '0;

      always @(posedge clk) begin
        req_before <= command_req;
        op_before <= command_op;
        addr_before <= command_addr;
        data_before <= command_data;
        if (command_req != req_before) ready_seen <= 1'b0;
        else if (ready && !command_req) ready_seen <= 1'b1;
        if (started) begin
          owed <= owed + 2'(m_req_valid) - 2'(m_rsp_valid && m_rsp_ready);
          owed_wait <= (owed != 0 && !(m_rsp_valid && m_rsp_ready)) ? owed_wait + 4'd1 : '0;
        end
        if (!started) assume (!command_req);
        if (command_req && !req_before) assume (ready_seen && !ack);
        if (command_req && req_before)
          assume (command_op == op_before && command_addr == addr_before && command_data == data_before);
        if (m_rsp_valid) assume (owed != 0);
        if (owed != 0 && int'(owed_wait) >= RSP_WAIT) assume (m_rsp_valid);
      end

      for (genvar k = 0; k < NC; k++) begin : g_core
        logic halted_reg = 1'b1;
        logic reg_wait = 1'b0;

        assign halted[k] = halted_reg;

        always @(posedge clk) begin
          if (halted_reg) halted_reg <= !(dbg_resume[k] || dbg_step[k] || core_leave[k]);
          else halted_reg <= core_stop[k];
          if (started && dbg_reg_valid[k] && !reg_done[k]) reg_wait <= 1'b1;
          else if (reg_done[k]) reg_wait <= 1'b0;
          assume (!reg_done[k] || reg_wait || dbg_reg_valid[k]);
        end

        // A request comes only from a command decoded with no host run of its core, and the
        // hold lasts from it to the command's end with the core: the resume's cycle, the step
        // until the core has halted again, the register access until its done. A step whose
        // request fell leaves the core running while it is not held.
        logic decode_before = 1'b0;
        logic host_before = 1'b0;
        logic step_open = 1'b0;
        logic step_left = 1'b0;
        logic step_dropped = 1'b0;
        logic reg_open = 1'b0;
        logic step_done;

        assign step_done = step_left && halted_reg;

        always @(posedge clk) begin
          decode_before <= dut.state_reg == S_DECODE;
          host_before <= host_run[k];
          if (!started) begin
            step_open <= 1'b0;
            reg_open <= 1'b0;
          end else if (dbg_step[k]) begin
            step_open <= 1'b1;
            step_left <= !halted_reg;
            step_dropped <= !dut.req_sync;
          end else if (step_open && step_done) begin
            step_open <= 1'b0;
          end else if (step_open) begin
            if (!halted_reg) step_left <= 1'b1;
            if (!dut.req_sync) step_dropped <= 1'b1;
          end
          if (started && dbg_reg_valid[k] && !reg_done[k]) reg_open <= 1'b1;
          else if (reg_done[k]) reg_open <= 1'b0;

          if (started) begin
            if (dbg_resume[k] || dbg_step[k] || dbg_reg_valid[k]) assert (decode_before && !host_before);
            if (dbg_resume[k]) assert (debug_hold[k]);
            if (dbg_step[k] || (step_open && !step_done && !step_dropped && dut.req_sync)) assert (debug_hold[k]);
            if (step_open && !step_done && !debug_hold[k]) assert (!halted_reg);
            if (dbg_reg_valid[k] || reg_open) assert (debug_hold[k]);
          end
        end
      end
    end else begin : g_tck
      logic req;
      logic [3:0] op;
      logic [31:0] addr;
      logic [31:0] data;
      logic [`PG_DBG_DR_W-1:0] capture_data;

      pg_debug_tck #(
          .NUM_CORES(1)
      ) dut (
          .jtag_tck        (clk),
          .jtag_trst_n     (started),
          .dbg_capture     (dbg_capture),
          .dbg_update      (dbg_update),
          .dbg_shift_data  (dbg_shift_data),
          .dbg_capture_data(capture_data),
          .command_req     (req),
          .command_op      (op),
          .command_addr    (addr),
          .command_data    (data),
          .command_ack     (command_ack),
          .clock_ready     (clock_ready),
          .result_op       (result_op),
          .result_status   (result_status),
          .result_data     (result_data),
          .clock_halted    (1'b0)
      );

      // the clk side acknowledges only a request, holds the acknowledge while the request is
      // up and drops it afterwards, and is ready only with no request and no acknowledge
      logic req_before = 1'b0;
      logic ack_before = 1'b0;
      always @(posedge clk) begin
        req_before <= req;
        ack_before <= command_ack;
        if (started) begin
          if (command_ack && !ack_before) assume (req);
          if (!command_ack && ack_before) assume (!req);
          if (clock_ready) assume (!req && !command_ack);
        end
      end

      // from the acknowledge to the request falling, and from the acknowledge falling and
      // the ready rising to the side being free, in TCK cycles
      logic free;
      assign free = dut.state_reg == 2'd0 && dut.ready_sync;
      always @(posedge clk) begin
        if (!started) begin
          wait_reg <= '0;
          free_wait_reg <= '0;
        end else begin
          wait_reg <= req && command_ack && wait_reg != 8'hff ? wait_reg + 8'd1 : '0;
          free_wait_reg <= !req && !command_ack && clock_ready && !free && free_wait_reg != 8'hff ?
              free_wait_reg + 8'd1 : '0;
        end
        if (started) begin
          assert (int'(wait_reg) <= 3);
          assert (int'(free_wait_reg) <= 3);
        end
      end
    end
  endgenerate

endmodule
