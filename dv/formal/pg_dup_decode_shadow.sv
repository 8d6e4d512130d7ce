`include "pg_defs.vh"

`define PG_DUP_FRONTEND dut.g_core[CORE].u_core.u_frontend
`define PG_DUP_DECODE dut.g_core[CORE].u_core.u_frontend.u_decode

// A decode with duplication off beside the decode of core CORE, on the same inputs. It is
// instantiated in the testbench top rather than bound, because nothing may be bound below a
// bound instance and decode carries bound checkers of its own.
module pg_dup_decode_shadow #(
    parameter int CORE = 0,
    parameter int NUM_UNITS = 6,
    parameter int DUP_EPOCH = `PG_DUP_EPOCH
);

  localparam int NU = NUM_UNITS;
  localparam int SW = `PG_SLOT_W;
  localparam int RW = `PG_REG_IDX_W;
  localparam int FW = 2 * NU;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ports of the decode under check
  logic clk;
  logic rst_n;
  logic hold;
  logic external_busy;
  logic [2:0] core_task_id;
  logic if2_valid;
  logic [`PG_PC_W-1:0] if2_pc;
  logic [NU*`PG_SLOT_W-1:0] if2_bundle;
  logic [NU-1:0] pre_execute;
  logic [NU-1:0] pre_mfsr;
  logic [NU-1:0] pre_predicated;
  logic [NU-1:0] pre_dest_valid;
  logic [NU*`PG_REG_IDX_W-1:0] pre_dest_index;
  logic [NU-1:0] pre_dest_load;
  logic [NU-1:0] pre_dest_multiply;
  logic [NU-1:0] pre_read_a_valid;
  logic [NU*`PG_REG_IDX_W-1:0] pre_read_a_index;
  logic [NU-1:0] pre_read_b_valid;
  logic [NU*`PG_REG_IDX_W-1:0] pre_read_b_index;
  logic [NU-1:0] pre_pred_write_valid;
  logic [NU*`PG_PRED_IDX_W-1:0] pre_pred_write_index;
  logic [NU*32-1:0] pre_immediate;
  logic pre_illegal;
  logic pre_ctrl_valid;
  logic [2:0] pre_ctrl_op;
  logic [`PG_PC_W-1:0] pre_branch_target;
  logic [`PG_PC_W-1:0] pre_return_address;
  logic [`PG_PC_W-1:0] pre_loop_end;
  logic pre_loop_level;
  logic [15:0] pre_loop_count;
  logic [NU*NU-1:0] pre_capable;
  logic pre_unrepairable;
  logic if2_mark;
  logic [4*NU*NU-1:0] fmap_path;
  logic router_delay_only;
  logic flush;
  logic boundary_block;
  logic [`PG_PC_W-1:0] sr_epc;
  logic [3:0] sr_cause;
  logic [31:0] sr_cycles;
  logic [`PG_NUM_PREDS-1:0] pred_state;
  logic [31:0] ctrl_read_data;
  logic frontend_enable;
  logic id_move;
  logic id_issue;
  logic id_valid;
  logic id_illegal;
  logic id_unrepairable;
  logic id_mark;
  logic id_split;
  logic route_first;
  logic route_wait;
  logic route_reroute;
  logic [`PG_PC_W-1:0] id_pc;
  logic id_branch;
  logic [`PG_PC_W-1:0] id_branch_target;
  logic id_setup;
  logic id_setup_level;
  logic [15:0] id_setup_count;
  logic [`PG_PC_W-1:0] id_setup_start;
  logic [`PG_PC_W-1:0] id_setup_end;
  logic id_halt;
  logic id_reti;
  logic pipeline_empty;
  logic [`PG_REG_IDX_W-1:0] ctrl_read_addr;
  logic [NU-1:0] issue_valid;
  logic [NU*`PG_SLOT_W-1:0] issue_slot;
  logic [NU*32-1:0] issue_imm;
  logic [NU*`PG_REG_IDX_W-1:0] issue_read_a;
  logic [NU*`PG_REG_IDX_W-1:0] issue_read_b;
  logic [NU-1:0] issue_use_a;
  logic [NU-1:0] issue_use_b;
  logic [NU*2*NU-1:0] issue_forward_a;
  logic [NU*2*NU-1:0] issue_forward_b;
  logic [NU-1:0] issue_capture;
  logic [NU-1:0] issue_captured;
  logic [NU*3-1:0] issue_capture_slot;
  logic [NU-1:0] issue_dup_valid;
  logic [NU*3-1:0] issue_dup_primary;
  logic issue_bundle_valid;
  logic [`PG_PC_W-1:0] issue_pc;

  assign clk = `PG_DUP_FRONTEND.clk;
  assign rst_n = `PG_DUP_FRONTEND.rst_n;
  assign hold = `PG_DUP_FRONTEND.hold;
  assign external_busy = `PG_DUP_FRONTEND.external_busy;
  assign core_task_id = `PG_DUP_FRONTEND.core_task_id;
  assign if2_valid = `PG_DUP_FRONTEND.if2_valid;
  assign if2_pc = `PG_DUP_FRONTEND.if2_pc;
  assign if2_bundle = `PG_DUP_FRONTEND.if2_bundle;
  assign pre_execute = `PG_DUP_FRONTEND.pre_execute;
  assign pre_mfsr = `PG_DUP_FRONTEND.pre_mfsr;
  assign pre_predicated = `PG_DUP_FRONTEND.pre_predicated;
  assign pre_dest_valid = `PG_DUP_FRONTEND.pre_dest_valid;
  assign pre_dest_index = `PG_DUP_FRONTEND.pre_dest_index;
  assign pre_dest_load = `PG_DUP_FRONTEND.pre_dest_load;
  assign pre_dest_multiply = `PG_DUP_FRONTEND.pre_dest_multiply;
  assign pre_read_a_valid = `PG_DUP_FRONTEND.pre_read_a_valid;
  assign pre_read_a_index = `PG_DUP_FRONTEND.pre_read_a_index;
  assign pre_read_b_valid = `PG_DUP_FRONTEND.pre_read_b_valid;
  assign pre_read_b_index = `PG_DUP_FRONTEND.pre_read_b_index;
  assign pre_pred_write_valid = `PG_DUP_FRONTEND.pre_pred_write_valid;
  assign pre_pred_write_index = `PG_DUP_FRONTEND.pre_pred_write_index;
  assign pre_immediate = `PG_DUP_FRONTEND.pre_immediate;
  assign pre_illegal = `PG_DUP_FRONTEND.pre_illegal;
  assign pre_ctrl_valid = `PG_DUP_FRONTEND.pre_ctrl_valid;
  assign pre_ctrl_op = `PG_DUP_FRONTEND.pre_ctrl_op;
  assign pre_branch_target = `PG_DUP_FRONTEND.pre_branch_target;
  assign pre_return_address = `PG_DUP_FRONTEND.pre_return_address;
  assign pre_loop_end = `PG_DUP_FRONTEND.pre_loop_end;
  assign pre_loop_level = `PG_DUP_FRONTEND.pre_loop_level;
  assign pre_loop_count = `PG_DUP_FRONTEND.pre_loop_count;
  assign pre_capable = `PG_DUP_FRONTEND.pre_capable;
  assign pre_unrepairable = `PG_DUP_FRONTEND.pre_unrepairable;
  assign if2_mark = `PG_DUP_FRONTEND.if2_mark;
  assign fmap_path = `PG_DUP_FRONTEND.fmap_path;
  assign router_delay_only = `PG_DUP_FRONTEND.router_delay_only;
  assign flush = `PG_DUP_FRONTEND.flush;
  assign boundary_block = `PG_DUP_FRONTEND.boundary_block;
  assign sr_epc = `PG_DUP_FRONTEND.core_epc;
  assign sr_cause = `PG_DUP_FRONTEND.core_cause;
  assign sr_cycles = `PG_DUP_FRONTEND.perf_cycles;
  assign pred_state = `PG_DUP_FRONTEND.pred_state;
  assign ctrl_read_data = `PG_DUP_FRONTEND.ctrl_read_data;
  assign frontend_enable = `PG_DUP_FRONTEND.frontend_enable;
  assign id_move = `PG_DUP_FRONTEND.id_move;
  assign id_issue = `PG_DUP_FRONTEND.id_issue;
  assign id_valid = `PG_DUP_FRONTEND.id_valid;
  assign id_illegal = `PG_DUP_FRONTEND.id_illegal;
  assign id_unrepairable = `PG_DUP_FRONTEND.id_unrepairable;
  assign id_mark = `PG_DUP_FRONTEND.id_mark;
  assign id_split = `PG_DUP_FRONTEND.id_split;
  assign route_first = `PG_DUP_FRONTEND.route_first;
  assign route_wait = `PG_DUP_FRONTEND.route_wait;
  assign route_reroute = `PG_DUP_FRONTEND.route_reroute;
  assign id_pc = `PG_DUP_FRONTEND.id_pc;
  assign id_branch = `PG_DUP_FRONTEND.id_branch;
  assign id_branch_target = `PG_DUP_FRONTEND.id_branch_target;
  assign id_setup = `PG_DUP_FRONTEND.id_setup;
  assign id_setup_level = `PG_DUP_FRONTEND.id_setup_level;
  assign id_setup_count = `PG_DUP_FRONTEND.id_setup_count;
  assign id_setup_start = `PG_DUP_FRONTEND.id_setup_start;
  assign id_setup_end = `PG_DUP_FRONTEND.id_setup_end;
  assign id_halt = `PG_DUP_FRONTEND.id_halt;
  assign id_reti = `PG_DUP_FRONTEND.id_reti;
  assign pipeline_empty = `PG_DUP_FRONTEND.pipeline_empty;
  assign ctrl_read_addr = `PG_DUP_FRONTEND.ctrl_read_addr;
  assign issue_valid = `PG_DUP_FRONTEND.issue_valid;
  assign issue_slot = `PG_DUP_FRONTEND.issue_slot;
  assign issue_imm = `PG_DUP_FRONTEND.issue_imm;
  assign issue_read_a = `PG_DUP_FRONTEND.issue_read_a;
  assign issue_read_b = `PG_DUP_FRONTEND.issue_read_b;
  assign issue_use_a = `PG_DUP_FRONTEND.issue_use_a;
  assign issue_use_b = `PG_DUP_FRONTEND.issue_use_b;
  assign issue_forward_a = `PG_DUP_FRONTEND.issue_forward_a;
  assign issue_forward_b = `PG_DUP_FRONTEND.issue_forward_b;
  assign issue_capture = `PG_DUP_FRONTEND.issue_capture;
  assign issue_captured = `PG_DUP_FRONTEND.issue_captured;
  assign issue_capture_slot = `PG_DUP_FRONTEND.issue_capture_slot;
  assign issue_dup_valid = `PG_DUP_FRONTEND.issue_dup_valid;
  assign issue_dup_primary = `PG_DUP_FRONTEND.issue_dup_primary;
  assign issue_bundle_valid = `PG_DUP_FRONTEND.issue_bundle_valid;
  assign issue_pc = `PG_DUP_FRONTEND.issue_pc;

  // duplication off: a second decode on the same inputs, which starts from the state of the
  // decode under check because the registers without a reset start at any value
  logic off_frontend_enable;
  logic off_id_move;
  logic off_id_issue;
  logic off_id_valid;
  logic off_id_illegal;
  logic off_id_unrepairable;
  logic off_id_mark;
  logic off_id_split;
  logic off_route_first;
  logic off_route_wait;
  logic off_route_reroute;
  logic [`PG_PC_W-1:0] off_id_pc;
  logic off_id_branch;
  logic [`PG_PC_W-1:0] off_id_branch_target;
  logic off_id_setup;
  logic off_id_setup_level;
  logic [15:0] off_id_setup_count;
  logic [`PG_PC_W-1:0] off_id_setup_start;
  logic [`PG_PC_W-1:0] off_id_setup_end;
  logic off_id_halt;
  logic off_id_reti;
  logic off_pipeline_empty;
  logic [RW-1:0] off_ctrl_read_addr;
  logic [NU-1:0] off_issue_valid;
  logic [NU*SW-1:0] off_issue_slot;
  logic [NU*32-1:0] off_issue_imm;
  logic [NU*RW-1:0] off_issue_read_a;
  logic [NU*RW-1:0] off_issue_read_b;
  logic [NU-1:0] off_issue_use_a;
  logic [NU-1:0] off_issue_use_b;
  logic [NU*FW-1:0] off_issue_forward_a;
  logic [NU*FW-1:0] off_issue_forward_b;
  logic [NU-1:0] off_issue_capture;
  logic [NU-1:0] off_issue_captured;
  logic [NU*3-1:0] off_issue_capture_slot;
  logic [NU-1:0] off_issue_dup_valid;
  logic [NU*3-1:0] off_issue_dup_primary;
  logic off_issue_bundle_valid;
  logic [`PG_PC_W-1:0] off_issue_pc;

  pg_decode #(
      .CORE_ID  (CORE),
      .NUM_UNITS(NU),
      .DUP_EPOCH(DUP_EPOCH)
  ) u_off (
      .clk(clk),
      .rst_n(rst_n),
      .hold(hold),
      .external_busy(external_busy),
      .core_task_id(core_task_id),
      .if2_valid(if2_valid),
      .if2_pc(if2_pc),
      .if2_bundle(if2_bundle),
      .pre_execute(pre_execute),
      .pre_mfsr(pre_mfsr),
      .pre_predicated(pre_predicated),
      .pre_dest_valid(pre_dest_valid),
      .pre_dest_index(pre_dest_index),
      .pre_dest_load(pre_dest_load),
      .pre_dest_multiply(pre_dest_multiply),
      .pre_read_a_valid(pre_read_a_valid),
      .pre_read_a_index(pre_read_a_index),
      .pre_read_b_valid(pre_read_b_valid),
      .pre_read_b_index(pre_read_b_index),
      .pre_pred_write_valid(pre_pred_write_valid),
      .pre_pred_write_index(pre_pred_write_index),
      .pre_immediate(pre_immediate),
      .pre_illegal(pre_illegal),
      .pre_ctrl_valid(pre_ctrl_valid),
      .pre_ctrl_op(pre_ctrl_op),
      .pre_branch_target(pre_branch_target),
      .pre_return_address(pre_return_address),
      .pre_loop_end(pre_loop_end),
      .pre_loop_level(pre_loop_level),
      .pre_loop_count(pre_loop_count),
      .pre_capable(pre_capable),
      .pre_unrepairable(pre_unrepairable),
      .if2_mark(if2_mark),
      .fmap_path(fmap_path),
      .router_delay_only(router_delay_only),
      .flush(flush),
      .boundary_block(boundary_block),
      .frontend_enable(off_frontend_enable),
      .id_move(off_id_move),
      .id_issue(off_id_issue),
      .id_valid(off_id_valid),
      .id_illegal(off_id_illegal),
      .id_unrepairable(off_id_unrepairable),
      .id_mark(off_id_mark),
      .id_split(off_id_split),
      .route_first(off_route_first),
      .route_wait(off_route_wait),
      .route_reroute(off_route_reroute),
      .id_pc(off_id_pc),
      .id_branch(off_id_branch),
      .id_branch_target(off_id_branch_target),
      .id_setup(off_id_setup),
      .id_setup_level(off_id_setup_level),
      .id_setup_count(off_id_setup_count),
      .id_setup_start(off_id_setup_start),
      .id_setup_end(off_id_setup_end),
      .id_halt(off_id_halt),
      .id_reti(off_id_reti),
      .pipeline_empty(off_pipeline_empty),
      .sr_epc(sr_epc),
      .sr_cause(sr_cause),
      .sr_cycles(sr_cycles),
      .pred_state(pred_state),
      .ctrl_read_addr(off_ctrl_read_addr),
      .ctrl_read_data(ctrl_read_data),
      .issue_valid(off_issue_valid),
      .issue_slot(off_issue_slot),
      .issue_imm(off_issue_imm),
      .issue_read_a(off_issue_read_a),
      .issue_read_b(off_issue_read_b),
      .issue_use_a(off_issue_use_a),
      .issue_use_b(off_issue_use_b),
      .issue_forward_a(off_issue_forward_a),
      .issue_forward_b(off_issue_forward_b),
      .issue_capture(off_issue_capture),
      .issue_captured(off_issue_captured),
      .issue_capture_slot(off_issue_capture_slot),
      .dup_enable(1'b0),
      .issue_dup_valid(off_issue_dup_valid),
      .issue_dup_primary(off_issue_dup_primary),
      .issue_bundle_valid(off_issue_bundle_valid),
      .issue_pc(off_issue_pc)
  );

  logic started = 1'b0;
  always @(negedge clk)
    if (!started && !rst_n) begin
      u_off.id_valid_reg = `PG_DUP_DECODE.id_valid_reg;
      u_off.id_pc_reg = `PG_DUP_DECODE.id_pc_reg;
      u_off.id_slot_reg = `PG_DUP_DECODE.id_slot_reg;
      u_off.id_execute_reg = `PG_DUP_DECODE.id_execute_reg;
      u_off.id_mfsr_reg = `PG_DUP_DECODE.id_mfsr_reg;
      u_off.id_predicated_reg = `PG_DUP_DECODE.id_predicated_reg;
      u_off.id_dest_valid_reg = `PG_DUP_DECODE.id_dest_valid_reg;
      u_off.id_dest_index_reg = `PG_DUP_DECODE.id_dest_index_reg;
      u_off.id_dest_load_reg = `PG_DUP_DECODE.id_dest_load_reg;
      u_off.id_dest_multiply_reg = `PG_DUP_DECODE.id_dest_multiply_reg;
      u_off.id_read_a_valid_reg = `PG_DUP_DECODE.id_read_a_valid_reg;
      u_off.id_read_a_index_reg = `PG_DUP_DECODE.id_read_a_index_reg;
      u_off.id_read_b_valid_reg = `PG_DUP_DECODE.id_read_b_valid_reg;
      u_off.id_read_b_index_reg = `PG_DUP_DECODE.id_read_b_index_reg;
      u_off.id_pred_write_valid_reg = `PG_DUP_DECODE.id_pred_write_valid_reg;
      u_off.id_pred_write_index_reg = `PG_DUP_DECODE.id_pred_write_index_reg;
      u_off.id_immediate_reg = `PG_DUP_DECODE.id_immediate_reg;
      u_off.id_illegal_reg = `PG_DUP_DECODE.id_illegal_reg;
      u_off.id_ctrl_valid_reg = `PG_DUP_DECODE.id_ctrl_valid_reg;
      u_off.id_ctrl_op_reg = `PG_DUP_DECODE.id_ctrl_op_reg;
      u_off.id_branch_target_reg = `PG_DUP_DECODE.id_branch_target_reg;
      u_off.id_return_reg = `PG_DUP_DECODE.id_return_reg;
      u_off.id_loop_end_reg = `PG_DUP_DECODE.id_loop_end_reg;
      u_off.id_loop_level_reg = `PG_DUP_DECODE.id_loop_level_reg;
      u_off.id_loop_count_reg = `PG_DUP_DECODE.id_loop_count_reg;
      u_off.id_capable_reg = `PG_DUP_DECODE.id_capable_reg;
      u_off.id_unrepairable_reg = `PG_DUP_DECODE.id_unrepairable_reg;
      u_off.id_mark_reg = `PG_DUP_DECODE.id_mark_reg;
      u_off.issue_valid_reg = `PG_DUP_DECODE.issue_valid_reg;
      u_off.issue_slot_reg = `PG_DUP_DECODE.issue_slot_reg;
      u_off.issue_imm_reg = `PG_DUP_DECODE.issue_imm_reg;
      u_off.issue_read_a_reg = `PG_DUP_DECODE.issue_read_a_reg;
      u_off.issue_read_b_reg = `PG_DUP_DECODE.issue_read_b_reg;
      u_off.issue_use_a_reg = `PG_DUP_DECODE.issue_use_a_reg;
      u_off.issue_use_b_reg = `PG_DUP_DECODE.issue_use_b_reg;
      u_off.issue_capture_reg = `PG_DUP_DECODE.issue_capture_reg;
      u_off.issue_captured_reg = `PG_DUP_DECODE.issue_captured_reg;
      u_off.issue_capture_slot_reg = `PG_DUP_DECODE.issue_capture_slot_reg;
      u_off.issue_forward_a_reg = `PG_DUP_DECODE.issue_forward_a_reg;
      u_off.issue_forward_b_reg = `PG_DUP_DECODE.issue_forward_b_reg;
      u_off.issue_bundle_valid_reg = `PG_DUP_DECODE.issue_bundle_valid_reg;
      u_off.issue_dup_valid_reg = `PG_DUP_DECODE.issue_dup_valid_reg;
      u_off.issue_dup_primary_reg = `PG_DUP_DECODE.issue_dup_primary_reg;
      u_off.issue_pc_reg = `PG_DUP_DECODE.issue_pc_reg;
      u_off.kept_branch_reg = `PG_DUP_DECODE.kept_branch_reg;
      u_off.kept_target_reg = `PG_DUP_DECODE.kept_target_reg;
      u_off.kept_setup_reg = `PG_DUP_DECODE.kept_setup_reg;
      u_off.kept_count_reg = `PG_DUP_DECODE.kept_count_reg;
      u_off.kept_halt_reg = `PG_DUP_DECODE.kept_halt_reg;
      u_off.kept_reti_reg = `PG_DUP_DECODE.kept_reti_reg;
      u_off.kept_cycles_reg = `PG_DUP_DECODE.kept_cycles_reg;
      u_off.u_router.pending_reg = `PG_DUP_DECODE.u_router.pending_reg;
      u_off.u_scoreboard.rr_write_reg = `PG_DUP_DECODE.u_scoreboard.rr_write_reg;
      u_off.u_scoreboard.rr_load_reg = `PG_DUP_DECODE.u_scoreboard.rr_load_reg;
      u_off.u_scoreboard.rr_multiply_reg = `PG_DUP_DECODE.u_scoreboard.rr_multiply_reg;
      u_off.u_scoreboard.rr_predicated_reg = `PG_DUP_DECODE.u_scoreboard.rr_predicated_reg;
      u_off.u_scoreboard.rr_index_reg = `PG_DUP_DECODE.u_scoreboard.rr_index_reg;
      u_off.u_scoreboard.rr_pred_write_reg = `PG_DUP_DECODE.u_scoreboard.rr_pred_write_reg;
      u_off.u_scoreboard.rr_pred_index_reg = `PG_DUP_DECODE.u_scoreboard.rr_pred_index_reg;
      u_off.u_scoreboard.ex1_valid_reg = `PG_DUP_DECODE.u_scoreboard.ex1_valid_reg;
      u_off.u_scoreboard.ex1_write_reg = `PG_DUP_DECODE.u_scoreboard.ex1_write_reg;
      u_off.u_scoreboard.ex1_load_reg = `PG_DUP_DECODE.u_scoreboard.ex1_load_reg;
      u_off.u_scoreboard.ex1_predicated_reg = `PG_DUP_DECODE.u_scoreboard.ex1_predicated_reg;
      u_off.u_scoreboard.ex1_index_reg = `PG_DUP_DECODE.u_scoreboard.ex1_index_reg;
      u_off.u_scoreboard.ex1_pred_write_reg = `PG_DUP_DECODE.u_scoreboard.ex1_pred_write_reg;
      u_off.u_scoreboard.ex1_pred_index_reg = `PG_DUP_DECODE.u_scoreboard.ex1_pred_index_reg;
      u_off.u_scoreboard.ex2_valid_reg = `PG_DUP_DECODE.u_scoreboard.ex2_valid_reg;
      u_off.u_scoreboard.ex2_write_reg = `PG_DUP_DECODE.u_scoreboard.ex2_write_reg;
      u_off.u_scoreboard.ex2_load_reg = `PG_DUP_DECODE.u_scoreboard.ex2_load_reg;
      u_off.u_scoreboard.ex2_index_reg = `PG_DUP_DECODE.u_scoreboard.ex2_index_reg;
      u_off.u_scoreboard.ex3_valid_reg = `PG_DUP_DECODE.u_scoreboard.ex3_valid_reg;
      u_off.u_scoreboard.ex3_write_reg = `PG_DUP_DECODE.u_scoreboard.ex3_write_reg;
      u_off.u_scoreboard.ex3_index_reg = `PG_DUP_DECODE.u_scoreboard.ex3_index_reg;
      u_off.u_dup_choice.epoch_count_reg = `PG_DUP_DECODE.u_dup_choice.epoch_count_reg;
      u_off.u_dup_choice.rotation_reg = `PG_DUP_DECODE.u_dup_choice.rotation_reg;
      u_off.u_dup_choice.start_mask_reg = `PG_DUP_DECODE.u_dup_choice.start_mask_reg;
      started = 1'b1;
    end

  logic control_same;
  logic router_same;
  logic scoreboard_same;
  logic [NU-1:0] lane_same;

  assign control_same = {off_frontend_enable, off_id_move, off_id_issue, off_id_valid,
      off_id_illegal, off_id_unrepairable, off_id_mark, off_id_split, off_route_first,
      off_route_wait, off_route_reroute, off_id_pc, off_id_branch, off_id_branch_target,
      off_id_setup, off_id_setup_level, off_id_setup_count, off_id_setup_start, off_id_setup_end,
      off_id_halt, off_id_reti, off_pipeline_empty, off_ctrl_read_addr, off_issue_bundle_valid,
      off_issue_pc} ===
      {frontend_enable, id_move, id_issue, id_valid, id_illegal, id_unrepairable, id_mark, id_split,
          route_first, route_wait, route_reroute, id_pc, id_branch, id_branch_target, id_setup,
          id_setup_level, id_setup_count, id_setup_start, id_setup_end, id_halt, id_reti,
          pipeline_empty, ctrl_read_addr, issue_bundle_valid, issue_pc};
  assign router_same = {u_off.unit_select, u_off.unit_captured, u_off.slot_capture,
      u_off.slot_pending, u_off.split, u_off.route_done, u_off.id_stall} ===
      {`PG_DUP_DECODE.unit_select, `PG_DUP_DECODE.unit_captured, `PG_DUP_DECODE.slot_capture, `PG_DUP_DECODE.slot_pending,
          `PG_DUP_DECODE.split, `PG_DUP_DECODE.route_done, `PG_DUP_DECODE.id_stall};

  always_comb begin
    scoreboard_same = {u_off.u_scoreboard.rr_write_reg, u_off.u_scoreboard.rr_load_reg,
        u_off.u_scoreboard.rr_pred_write_reg, u_off.u_scoreboard.ex1_valid_reg,
        u_off.u_scoreboard.ex1_write_reg, u_off.u_scoreboard.ex1_load_reg,
        u_off.u_scoreboard.ex1_pred_write_reg, u_off.u_scoreboard.ex2_valid_reg,
        u_off.u_scoreboard.ex2_write_reg, u_off.u_scoreboard.ex2_load_reg,
        u_off.u_scoreboard.ex3_valid_reg, u_off.u_scoreboard.ex3_write_reg} ===
        {`PG_DUP_DECODE.u_scoreboard.rr_write_reg, `PG_DUP_DECODE.u_scoreboard.rr_load_reg,
            `PG_DUP_DECODE.u_scoreboard.rr_pred_write_reg, `PG_DUP_DECODE.u_scoreboard.ex1_valid_reg,
            `PG_DUP_DECODE.u_scoreboard.ex1_write_reg, `PG_DUP_DECODE.u_scoreboard.ex1_load_reg,
            `PG_DUP_DECODE.u_scoreboard.ex1_pred_write_reg, `PG_DUP_DECODE.u_scoreboard.ex2_valid_reg,
            `PG_DUP_DECODE.u_scoreboard.ex2_write_reg, `PG_DUP_DECODE.u_scoreboard.ex2_load_reg,
            `PG_DUP_DECODE.u_scoreboard.ex3_valid_reg, `PG_DUP_DECODE.u_scoreboard.ex3_write_reg};
    for (int u = 0; u < NU; u++) begin
      if (u_off.u_scoreboard.rr_write_reg[u] &&
          {u_off.u_scoreboard.rr_index_reg[u*RW+:RW], u_off.u_scoreboard.rr_multiply_reg[u],
           u_off.u_scoreboard.rr_predicated_reg[u]} !==
          {`PG_DUP_DECODE.u_scoreboard.rr_index_reg[u*RW+:RW], `PG_DUP_DECODE.u_scoreboard.rr_multiply_reg[u],
           `PG_DUP_DECODE.u_scoreboard.rr_predicated_reg[u]})
        scoreboard_same = 1'b0;
      if (u_off.u_scoreboard.rr_pred_write_reg[u] &&
          u_off.u_scoreboard.rr_pred_index_reg[u*3+:3] !==
          `PG_DUP_DECODE.u_scoreboard.rr_pred_index_reg[u*3+:3])
        scoreboard_same = 1'b0;
      if (u_off.u_scoreboard.ex1_write_reg[u] &&
          {u_off.u_scoreboard.ex1_index_reg[u*RW+:RW], u_off.u_scoreboard.ex1_predicated_reg[u]} !==
          {`PG_DUP_DECODE.u_scoreboard.ex1_index_reg[u*RW+:RW],
              `PG_DUP_DECODE.u_scoreboard.ex1_predicated_reg[u]})
        scoreboard_same = 1'b0;
      if (u_off.u_scoreboard.ex1_pred_write_reg[u] &&
          u_off.u_scoreboard.ex1_pred_index_reg[u*3+:3] !==
          `PG_DUP_DECODE.u_scoreboard.ex1_pred_index_reg[u*3+:3])
        scoreboard_same = 1'b0;
      if (u_off.u_scoreboard.ex2_write_reg[u] &&
          u_off.u_scoreboard.ex2_index_reg[u*RW+:RW] !==
          `PG_DUP_DECODE.u_scoreboard.ex2_index_reg[u*RW+:RW])
        scoreboard_same = 1'b0;
      if (u_off.u_scoreboard.ex3_write_reg[u] &&
          u_off.u_scoreboard.ex3_index_reg[u*RW+:RW] !==
          `PG_DUP_DECODE.u_scoreboard.ex3_index_reg[u*RW+:RW])
        scoreboard_same = 1'b0;
    end
  end

  always_comb
    for (int u = 0; u < NU; u++)
      lane_same[u] = !(off_issue_valid[u] || off_issue_capture[u]) ||
          {off_issue_slot[u*SW+:SW], off_issue_imm[u*32+:32], off_issue_read_a[u*RW+:RW],
           off_issue_read_b[u*RW+:RW], off_issue_use_a[u], off_issue_use_b[u],
           off_issue_forward_a[u*FW+:FW], off_issue_forward_b[u*FW+:FW],
           off_issue_capture_slot[u*3+:3]} ===
          {issue_slot[u*SW+:SW], issue_imm[u*32+:32], issue_read_a[u*RW+:RW],
           issue_read_b[u*RW+:RW], issue_use_a[u], issue_use_b[u], issue_forward_a[u*FW+:FW],
           issue_forward_b[u*FW+:FW], issue_capture_slot[u*3+:3]};

  a_dup_control_unchanged :
  assert property (control_same)
  else $error("decode: ID, interlock or hold outputs differ from those with duplication off");

  a_dup_routing_unchanged :
  assert property (router_same)
  else
    $error("decode: the router's decision or the interlock differs from that with duplication off");

  a_dup_scoreboard_unchanged :
  assert property (scoreboard_same)
  else $error("decode: a scoreboard entry differs from that with duplication off");

  a_dup_packet_unchanged :
  assert property ({off_issue_valid, off_issue_capture, off_issue_captured} ===
                   {issue_valid, issue_capture, issue_captured} && lane_same == '1)
  else $error("decode: the issue packet's primary lanes differ from those with duplication off");

endmodule

`undef PG_DUP_FRONTEND
`undef PG_DUP_DECODE
