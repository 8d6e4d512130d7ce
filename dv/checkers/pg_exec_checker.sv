`include "pg_defs.vh"

module pg_exec_checker #(
    parameter int NUM_UNITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic [NUM_UNITS-1:0] issue_valid,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input logic [NUM_UNITS*32-1:0] issue_imm,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    input logic [NUM_UNITS-1:0] issue_capture,
    input logic [NUM_UNITS-1:0] issue_captured,
    input logic [NUM_UNITS*3-1:0] issue_capture_slot,
    input logic test_mode,
    input logic [NUM_UNITS-1:0] ex1_valid_reg,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] ex1_slot_reg,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] ex1_forward_a_reg,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] ex1_forward_b_reg,
    input logic [NUM_UNITS-1:0] execute,
    input logic [NUM_UNITS*32-1:0] result_value,
    input logic [NUM_UNITS-1:0] result_wrote,
    input logic [NUM_UNITS*32-1:0] writeback_value,
    input logic [NUM_UNITS-1:0] writeback_wrote,
    input logic [NUM_UNITS-1:0] writeback_load,
    input logic [NUM_UNITS-1:0] unit_write_request,
    input logic [NUM_UNITS-1:0] unit_pred_request,
    input logic [NUM_UNITS-1:0] unit_acc_request,
    input logic [1:0] mem_valid,
    input logic [1:0] load_valid,
    input logic [2*`PG_REG_IDX_W-1:0] load_rd,
    input logic [2*32-1:0] load_data,
    input logic [NUM_UNITS-1:0] rf_write_enable,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] rf_write_addr,
    input logic [NUM_UNITS-1:0] rf_write_load,
    input logic [NUM_UNITS-1:0] pred_write_enable,
    input logic [NUM_UNITS*`PG_PRED_IDX_W-1:0] pred_write_index,
    input logic [NUM_UNITS-1:0] acc_write_enable,
    input logic [NUM_UNITS*`PG_ACC_IDX_W-1:0] acc_write_index
);

  localparam int ForwardWidth = 2 * NUM_UNITS;
  localparam int LsuBase = NUM_UNITS - 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nothing moves and nothing is written under hold
  a_hold_no_write :
  assert property (hold |-> !(|rf_write_enable) && !(|pred_write_enable) && !(|acc_write_enable));

  a_hold_stage_stable :
  assert property (hold |=> $stable(
      {ex1_valid_reg, ex1_slot_reg, ex1_forward_a_reg, ex1_forward_b_reg}
  ));

  a_hold_forward_stable :
  assert property (hold |=> $stable(
      {result_value, result_wrote, writeback_value, writeback_wrote, writeback_load}
  ));

  // the issue packet and the load returns are held with the pipeline
  a_hold_issue_stable :
  assert property (hold |=> $stable(
      {issue_valid, issue_slot, issue_imm, issue_forward_a, issue_forward_b}
  ));

  a_hold_load_stable :
  assert property (hold |=> $stable({load_valid, load_rd, load_data}));

  // operations that did not execute leave no trace
  a_write_needs_request :
  assert property (rf_write_enable == (unit_write_request & {NUM_UNITS{!hold}}));

  a_acc_write_needs_request :
  assert property (acc_write_enable == (unit_acc_request & {NUM_UNITS{!hold}}));

  a_pred_needs_execute :
  assert property ((unit_pred_request & ~execute) == '0);

  a_mem_needs_execute :
  assert property ((mem_valid & ~execute[LsuBase+:2]) == 2'b00);

  // a load-store unit never sees an ex2 result and a load in one cycle
  for (genvar p = 0; p < 2; p++) begin : g_port
    a_no_ex2_ex3_collision :
    assert property (load_valid[p] |-> rf_write_load[LsuBase+p]);
  end

  // forwarding: at most one candidate per path kind actually wrote
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_consumer
    for (genvar k = 0; k < 2; k++) begin : g_operand
      logic [ForwardWidth-1:0] forward;
      logic [NUM_UNITS-1:0] result_hit;
      logic [NUM_UNITS-1:0] core_hit;
      logic [NUM_UNITS-1:0] load_hit;
      logic [NUM_UNITS-1:0] result_marked;

      assign forward = (k == 0) ? ex1_forward_a_reg[u*ForwardWidth+:ForwardWidth] :
          ex1_forward_b_reg[u*ForwardWidth+:ForwardWidth];
      assign result_marked = forward[NUM_UNITS-1:0];
      assign result_hit = result_marked & result_wrote;
      assign core_hit = forward[ForwardWidth-1:NUM_UNITS] & writeback_wrote & ~writeback_load;
      assign load_hit = forward[ForwardWidth-1:NUM_UNITS] & writeback_wrote & writeback_load;

      a_one_result_candidate :
      assert property (ex1_valid_reg[u] |-> $onehot0(result_hit));

      a_one_core_writeback_candidate :
      assert property (ex1_valid_reg[u] |-> $onehot0(core_hit));

      a_one_load_writeback_candidate :
      assert property (ex1_valid_reg[u] |-> $onehot0(load_hit));

      // a result-path producer that writes in ex2 must carry an alu or shift result
      a_result_path_class :
      assert property (ex1_valid_reg[u] |->
          (result_marked & unit_write_request & ~rf_write_load & ~result_wrote) == '0);
    end
  end

  // destinations written in one cycle
  for (genvar i = 0; i < NUM_UNITS; i++) begin : g_first
    for (genvar j = i + 1; j < NUM_UNITS; j++) begin : g_second
      a_register_write_order :
      assert property (rf_write_enable[i] && rf_write_enable[j] &&
          (rf_write_addr[i*`PG_REG_IDX_W+:`PG_REG_IDX_W] ==
           rf_write_addr[j*`PG_REG_IDX_W+:`PG_REG_IDX_W]) |->
          rf_write_load[i] != rf_write_load[j]);

      a_pred_write_unique :
      assert property (pred_write_enable[i] && pred_write_enable[j] |->
          pred_write_index[i*`PG_PRED_IDX_W+:`PG_PRED_IDX_W] !=
          pred_write_index[j*`PG_PRED_IDX_W+:`PG_PRED_IDX_W]);

      a_acc_write_unique :
      assert property (acc_write_enable[i] && acc_write_enable[j] |->
          acc_write_index[i*`PG_ACC_IDX_W+:`PG_ACC_IDX_W] !=
          acc_write_index[j*`PG_ACC_IDX_W+:`PG_ACC_IDX_W]);
    end
  end

  // split bundles: a capturing lane executes nothing, and a delayed operation reads its
  // operands from an existing slot's capture registers, never from a forwarding path
  a_capture_lane_idle :
  assert property ((issue_capture & issue_valid) == '0);

  a_captured_needs_issue :
  assert property ((issue_captured & ~issue_valid) == '0);

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_captured
    a_captured_no_forward :
    assert property (issue_captured[u] |->
        issue_forward_a[u*ForwardWidth+:ForwardWidth] == '0 &&
        issue_forward_b[u*ForwardWidth+:ForwardWidth] == '0);

    a_capture_slot_exists :
    assert property (issue_captured[u] |-> int'(issue_capture_slot[u*3+:3]) < NUM_UNITS);
  end

  // test mode: accumulators and the split-bundle fields stay untouched
  a_test_no_acc_write :
  assert property (test_mode |-> !(|acc_write_enable));

  a_test_no_capture :
  assert property (test_mode |-> !(|issue_capture) && !(|issue_captured));

  // p0 writes are dropped before they reach the file
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_pred
    a_no_p0_write :
    assert property (pred_write_enable[u] |->
        pred_write_index[u*`PG_PRED_IDX_W+:`PG_PRED_IDX_W] != '0);
  end

endmodule

bind pg_exec pg_exec_checker #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_exec_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hold(hold),
    .issue_valid(issue_valid),
    .issue_slot(issue_slot),
    .issue_imm(issue_imm),
    .issue_forward_a(issue_forward_a),
    .issue_forward_b(issue_forward_b),
    .issue_capture(issue_capture),
    .issue_captured(issue_captured),
    .issue_capture_slot(issue_capture_slot),
    .test_mode(test_mode),
    .ex1_valid_reg(ex1_valid_reg),
    .ex1_slot_reg(ex1_slot_reg),
    .ex1_forward_a_reg(ex1_forward_a_reg),
    .ex1_forward_b_reg(ex1_forward_b_reg),
    .execute(execute),
    .result_value(result_value),
    .result_wrote(result_wrote),
    .writeback_value(writeback_value),
    .writeback_wrote(writeback_wrote),
    .writeback_load(writeback_load),
    .unit_write_request(unit_write_request),
    .unit_pred_request(unit_pred_request),
    .unit_acc_request(unit_acc_request),
    .mem_valid(mem_valid),
    .load_valid(load_valid),
    .load_rd(load_rd),
    .load_data(load_data),
    .rf_write_enable(rf_write_enable),
    .rf_write_addr(rf_write_addr),
    .rf_write_load(rf_write_load),
    .pred_write_enable(pred_write_enable),
    .pred_write_index(pred_write_index),
    .acc_write_enable(acc_write_enable),
    .acc_write_index(acc_write_index)
);
