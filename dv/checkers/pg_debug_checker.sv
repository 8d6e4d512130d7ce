`include "pg_defs.vh"

module pg_debug_checker #(
    parameter int NUM_CORES = 4
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              crossing_rst_n,
    input logic                                              command_req,
    input logic                                              req_sync,
    input logic [                                       3:0] command_op,
    input logic [                                      31:0] command_addr,
    input logic [                                      31:0] command_data,
    input logic                                              command_ack,
    input logic                                              clock_ready,
    input logic [                                       3:0] result_op,
    input logic [                                       1:0] result_status,
    input logic [                                      31:0] result_data,
    input logic [                                       3:0] state_reg,
    input logic                                              finish,
    input logic [                                       1:0] owed_reg,
    input logic                                              reg_owed_reg,
    input logic [                                       3:0] op_reg,
    input logic                                              boot_running,
    input logic                                              sel_halted,
    input logic [                           `PG_STATE_W-1:0] sel_state,
    input logic                                              sel_host_run,
    input logic [                             NUM_CORES-1:0] core_halted,
    input logic [                             NUM_CORES-1:0] host_run,
    input logic [                             NUM_CORES-1:0] debug_hold,
    input logic [                             NUM_CORES-1:0] dbg_resume,
    input logic [                             NUM_CORES-1:0] dbg_step,
    input logic [                             NUM_CORES-1:0] dbg_reg_valid,
    input logic [                             NUM_CORES-1:0] dbg_reg_done,
    input logic [         NUM_CORES*`PG_NUM_BREAKPOINTS-1:0] dbg_bp_enable,
    input logic [NUM_CORES*`PG_NUM_BREAKPOINTS*`PG_PC_W-1:0] dbg_bp_addr,
    input logic                                              m_req_valid,
    input logic                                              m_req_ready,
    input logic [                            `PG_BUS_AW-1:0] m_req_addr,
    input logic                                              m_req_write,
    input logic [                         `PG_BUS_LEN_W-1:0] m_req_len,
    input logic                                              m_req_last,
    input logic [                            `PG_BUS_DW-1:0] m_req_wdata,
    input logic [                            `PG_BUS_SW-1:0] m_req_wstrb,
    input logic                                              m_rsp_valid,
    input logic                                              m_rsp_ready,
    input logic                                              m_rsp_last
);

  localparam int BP = `PG_NUM_BREAKPOINTS;
  localparam int PC_W = `PG_PC_W;
  localparam logic [3:0] S_SETTLE = 4'd0;
  localparam logic [3:0] S_IDLE = 4'd1;
  localparam logic [3:0] S_DECODE = 4'd2;
  localparam logic [3:0] S_MEM_RSP = 4'd4;
  localparam logic [3:0] S_REG = 4'd5;
  localparam logic [3:0] S_DONE = 4'd9;
  localparam logic [3:0] S_DRAIN = 4'd10;
  localparam logic [3:0] S_ABORTED = 4'd11;

  // shadow of the commands, and of the command that owns each owed response
  int command_number;
  int owed;
  int owner_queue[$];
  int reg_owner;
  logic reg_pending;
  logic req_fire;
  logic rsp_fire;

  assign req_fire = m_req_valid && m_req_ready;
  assign rsp_fire = m_rsp_valid && m_rsp_ready && m_rsp_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      command_number <= 0;
      owed <= 0;
      owner_queue.delete();
      reg_pending <= 1'b0;
      reg_owner   <= -1;
    end else begin
      if (state_reg == S_IDLE && req_sync) command_number <= command_number + 1;
      if (req_fire) owner_queue.push_back(command_number);
      if (rsp_fire && owner_queue.size() > 0) void'(owner_queue.pop_front());
      owed <= owed + int'(req_fire) - int'(rsp_fire);
      if (|dbg_reg_valid) begin
        reg_pending <= 1'b1;
        reg_owner   <= command_number;
      end else if (reg_pending && |dbg_reg_done) begin
        reg_pending <= 1'b0;
      end
    end
  end

  // four-phase handshake, clk side
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(command_ack) |-> $past(req_sync))
  else $error("a_ack_needs_request");

  // rst_n in the antecedent as well, because a reset of one cycle is over before
  // the disable sees it
  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && command_ack && req_sync |=> command_ack)
  else $error("a_ack_held");

  a_ack_drops :
  assert property (@(posedge clk) disable iff (!rst_n) command_ack && !req_sync |=> !command_ack)
  else $error("a_ack_drops");

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) command_ack |-> $stable(
      {result_op, result_status, result_data}
  ))
  else $error("a_result_stable");

  // The TCK side takes the result at the edge at which it drops its request,
  // so an acknowledged result must not change before the request is low, also
  // under rst_n. The raw request is sampled here because rst_n clears req_sync,
  // and jtag_trst_n, which resets the crossing, ends the hand-over.
  logic result_owed = 1'b0;

  always @(posedge clk) result_owed <= crossing_rst_n && (result_owed || command_ack) && command_req;

  a_result_held :
  assert property (@(posedge clk) result_owed |-> $stable({result_op, result_status, result_data}))
  else $error("a_result_held");

  // the TCK side holds the command words while its request is up
  a_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_sync |-> $stable(
      {command_op, command_addr, command_data}
  ))
  else $error("a_command_stable");

  a_ready_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      clock_ready |-> !command_ack && owed_reg == 2'd0 && !reg_owed_reg && !m_req_valid)
  else $error("a_ready_quiet");

  a_result_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) finish |=> result_status != `PG_DBG_BUSY)
  else $error("a_result_status_known");

  // initiator
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid &&
      $stable(
      {m_req_addr, m_req_write, m_req_len, m_req_last, m_req_wdata, m_req_wstrb}
  ))
  else $error("a_req_held");

  a_req_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> m_req_len == '0 && m_req_last)
  else $error("a_req_one_beat");

  a_req_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_write |-> m_req_wstrb == (16'h000F << {m_req_addr[3:2], 2'b00}))
  else $error("a_req_one_word");

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> owed == 0)
  else $error("a_one_outstanding");

  // owed responses
  a_owed_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> owed > 0)
  else $error("a_owed_not_negative");

  a_owed_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(owed_reg) == owed)
  else $error("a_owed_count");

  // a response completes only the command that asked for it
  a_rsp_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_MEM_RSP && rsp_fire && finish |->
      owner_queue.size() > 0 && owner_queue[0] == command_number)
  else $error("a_rsp_owner");

  a_reg_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_REG && finish |-> reg_pending && reg_owner == command_number)
  else $error("a_reg_owner");

  a_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_DECODE |-> owed == 0 && !reg_pending)
  else $error("a_start_drained");

  // core ports
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    a_reg_valid_halted :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_reg_valid[core] |-> core_halted[core])
    else $error("a_reg_valid_halted");

    a_reg_valid_once :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_reg_valid[core] |-> !reg_pending)
    else $error("a_reg_valid_once");

    a_resume_halted :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbg_resume[core] || dbg_step[core] |-> core_halted[core])
    else $error("a_resume_halted");

    a_bp_static :
    assert property (@(posedge clk) disable iff (!rst_n) !core_halted[core] && $past(
        !core_halted[core]
    ) |-> $stable(
        {dbg_bp_enable[core*BP+:BP], dbg_bp_addr[core*BP*PC_W+:BP*PC_W]}
    ))
    else $error("a_bp_static");

    // rst_n clears the breakpoints, also at the core's ports
    a_bp_reset_clear :
    assert property (@(posedge clk) $rose(rst_n) |-> dbg_bp_enable[core*BP+:BP] == '0)
    else $error("a_bp_reset_clear");

    // A host self-test or rebinding keeps the core: no request comes from a command decoded
    // during one, and the coordinator takes none while a command holds the core.
    a_request_not_host :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbg_resume[core] || dbg_step[core] || dbg_reg_valid[core] |->
        !host_run[core] && $past(state_reg == S_DECODE && !host_run[core]))
    else $error("a_request_not_host");

    a_hold_not_host :
    assert property (@(posedge clk) disable iff (!rst_n) debug_hold[core] |-> !host_run[core])
    else $error("a_hold_not_host");

    // the hold lasts from the request to the command's end with the core: the resume's cycle,
    // the step until the core has halted again, the register access until its done. A step
    // whose request the TCK side dropped leaves the core running instead.
    logic step_open;
    logic step_left;
    logic step_dropped;
    logic reg_open;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_open    <= 1'b0;
        step_left    <= 1'b0;
        step_dropped <= 1'b0;
        reg_open     <= 1'b0;
      end else begin
        if (dbg_step[core]) begin
          step_open    <= 1'b1;
          step_left    <= !core_halted[core];
          step_dropped <= !req_sync;
        end else if (step_open && step_left && core_halted[core]) begin
          step_open <= 1'b0;
        end else if (step_open) begin
          if (!core_halted[core]) step_left <= 1'b1;
          if (!req_sync) step_dropped <= 1'b1;
        end
        if (dbg_reg_valid[core] && !dbg_reg_done[core]) reg_open <= 1'b1;
        else if (dbg_reg_done[core]) reg_open <= 1'b0;
      end
    end

    a_resume_held :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_resume[core] |-> debug_hold[core])
    else $error("a_resume_held");

    a_step_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbg_step[core] || (step_open && !(step_left && core_halted[core]) && !step_dropped && req_sync) |->
        debug_hold[core])
    else $error("a_step_held");

    a_step_dropped_running :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_open && !(step_left && core_halted[core]) && !debug_hold[core] |-> !core_halted[core])
    else $error("a_step_dropped_running");

    a_reg_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        dbg_reg_valid[core] || reg_open |-> debug_hold[core])
    else $error("a_reg_held");
  end

  // exactly one finish for each request, also across rst_n, and the acknowledge
  // two cycles after it
  int finishes;
  logic req_seen;

  always_ff @(posedge clk) begin
    req_seen <= command_req;
    if (command_req && !req_seen) finishes <= 0;
    else if (finish && rst_n) finishes <= finishes + 1;
  end

  a_one_finish :
  assert property (@(posedge clk) disable iff (!rst_n) finishes <= 1)
  else $error("a_one_finish");
  a_ack_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_ack && !$past(command_ack) && $past(rst_n, 2) |-> finishes == 1)
  else $error("a_ack_after_finish");
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) finish && req_sync |-> ##2 (command_ack || !req_sync))
  else $error("a_ack_bound");

  c_abort_owed :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == S_DRAIN && owed > 0);
  c_abort_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == S_ABORTED);
  c_ack_again_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_DONE && $past(state_reg) == S_SETTLE);
  // a command that only the host run of its core refuses
  c_refused_host_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_reg == S_DECODE && sel_host_run && sel_halted && !boot_running &&
      (((op_reg == `PG_DBG_OP_RESUME || op_reg == `PG_DBG_OP_STEP) && sel_state == `PG_ST_HALTED) ||
      op_reg == `PG_DBG_OP_REG_READ || op_reg == `PG_DBG_OP_REG_WRITE));

endmodule

bind pg_debug pg_debug_checker #(
    .NUM_CORES(NUM_CORES)
) u_pg_debug_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .crossing_rst_n (crossing_rst_n),
    .command_req    (command_req),
    .req_sync       (req_sync),
    .command_op     (command_op),
    .command_addr   (command_addr),
    .command_data   (command_data),
    .command_ack    (command_ack),
    .clock_ready    (clock_ready),
    .result_op      (result_op),
    .result_status  (result_status),
    .result_data    (result_data),
    .state_reg      (state_reg),
    .finish         (finish),
    .owed_reg       (owed_reg),
    .reg_owed_reg   (reg_owed_reg),
    .op_reg         (op_reg),
    .boot_running   (boot_running),
    .sel_halted     (sel_halted),
    .sel_state      (sel_state),
    .sel_host_run   (sel_host_run),
    .core_halted    (core_halted),
    .host_run       (host_run),
    .debug_hold     (debug_hold),
    .dbg_resume     (dbg_resume),
    .dbg_step       (dbg_step),
    .dbg_reg_valid  (dbg_reg_valid),
    .dbg_reg_done   (dbg_reg_done),
    .dbg_bp_enable  (dbg_bp_enable),
    .dbg_bp_addr    (dbg_bp_addr),
    .m_req_valid    (m_req_valid),
    .m_req_ready    (m_req_ready),
    .m_req_addr     (m_req_addr),
    .m_req_write    (m_req_write),
    .m_req_len      (m_req_len),
    .m_req_last     (m_req_last),
    .m_req_wdata    (m_req_wdata),
    .m_req_wstrb    (m_req_wstrb),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_ready    (m_rsp_ready),
    .m_rsp_last     (m_rsp_last)
);
