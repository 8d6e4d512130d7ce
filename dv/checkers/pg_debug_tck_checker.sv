`include "pg_defs.vh"

module pg_debug_tck_checker (
    input logic        jtag_tck,
    input logic        jtag_trst_n,
    input logic [ 1:0] state_reg,
    input logic        req_reg,
    input logic        ack_sync,
    input logic        capture_busy_reg,
    input logic        start,
    input logic [ 3:0] command_op,
    input logic [31:0] command_addr,
    input logic [31:0] command_data,
    input logic [ 3:0] last_op_reg,
    input logic [ 1:0] last_status_reg,
    input logic [31:0] last_result_reg
);

  localparam logic [1:0] T_IDLE = 2'd0;
  localparam logic [1:0] T_REQUEST = 2'd1;
  localparam logic [1:0] T_RELEASE = 2'd2;

  // jtag_trst_n changes registers between edges, so the first edge after it compares nothing
  logic armed;

  always @(posedge jtag_tck or negedge jtag_trst_n) begin
    if (!jtag_trst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // the request stays up until the acknowledge is seen
  a_req_held :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n) req_reg && !ack_sync |=> req_reg)
  else $error("a_req_held");

  a_req_from_free_capture :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n) armed && $rose(
      req_reg
  ) |-> $past(
      state_reg == T_IDLE && !capture_busy_reg && start
  ))
  else $error("a_req_from_free_capture");

  a_command_stable :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n) armed && req_reg && $past(
      req_reg
  ) |-> $stable(
      {command_op, command_addr, command_data}
  ))
  else $error("a_command_stable");

  a_command_not_nop :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n)
      req_reg |-> command_op != `PG_DBG_OP_NOP)
  else $error("a_command_not_nop");

  // the last result changes only when an acknowledge is taken
  a_result_at_ack :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n) armed && !$stable(
      {last_op_reg, last_status_reg, last_result_reg}
  ) |-> $past(
      state_reg == T_REQUEST && ack_sync
  ))
  else $error("a_result_at_ack");

  // each phase of the handshake moves on at the first edge that sees the acknowledge change
  a_req_drops :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n)
      state_reg == T_REQUEST && ack_sync |=> !req_reg)
  else $error("a_req_drops");
  a_release_ends :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n)
      state_reg == T_RELEASE && !ack_sync |=> state_reg == T_IDLE)
  else $error("a_release_ends");

  a_result_not_busy :
  assert property (@(posedge jtag_tck) disable iff (!jtag_trst_n) last_status_reg != `PG_DBG_BUSY)
  else $error("a_result_not_busy");

endmodule

bind pg_debug_tck pg_debug_tck_checker u_pg_debug_tck_checker (
    .jtag_tck        (jtag_tck),
    .jtag_trst_n     (jtag_trst_n),
    .state_reg       (state_reg),
    .req_reg         (req_reg),
    .ack_sync        (ack_sync),
    .capture_busy_reg(capture_busy_reg),
    .start           (start),
    .command_op      (command_op),
    .command_addr    (command_addr),
    .command_data    (command_data),
    .last_op_reg     (last_op_reg),
    .last_status_reg (last_status_reg),
    .last_result_reg (last_result_reg)
);
