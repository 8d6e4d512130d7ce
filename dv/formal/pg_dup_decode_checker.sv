`include "pg_defs.vh"

module pg_dup_decode_checker #(
    parameter int CORE_ID = 0,
    parameter int NUM_UNITS = 6,
    parameter logic [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}},
    parameter int DUP_EPOCH = `PG_DUP_EPOCH
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic external_busy,
    input logic [2:0] core_task_id,
    input logic if2_valid,
    input logic [`PG_PC_W-1:0] if2_pc,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] if2_bundle,
    input logic [NUM_UNITS-1:0] pre_execute,
    input logic [NUM_UNITS-1:0] pre_mfsr,
    input logic [NUM_UNITS-1:0] pre_predicated,
    input logic [NUM_UNITS-1:0] pre_dest_valid,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] pre_dest_index,
    input logic [NUM_UNITS-1:0] pre_dest_load,
    input logic [NUM_UNITS-1:0] pre_dest_multiply,
    input logic [NUM_UNITS-1:0] pre_read_a_valid,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] pre_read_a_index,
    input logic [NUM_UNITS-1:0] pre_read_b_valid,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] pre_read_b_index,
    input logic [NUM_UNITS-1:0] pre_pred_write_valid,
    input logic [NUM_UNITS*`PG_PRED_IDX_W-1:0] pre_pred_write_index,
    input logic [NUM_UNITS*32-1:0] pre_immediate,
    input logic pre_illegal,
    input logic pre_ctrl_valid,
    input logic [2:0] pre_ctrl_op,
    input logic [`PG_PC_W-1:0] pre_branch_target,
    input logic [`PG_PC_W-1:0] pre_return_address,
    input logic [`PG_PC_W-1:0] pre_loop_end,
    input logic pre_loop_level,
    input logic [15:0] pre_loop_count,
    input logic [NUM_UNITS*NUM_UNITS-1:0] pre_capable,
    input logic pre_unrepairable,
    input logic if2_mark,
    input logic [NUM_UNITS*3-1:0] fmap_op,
    input logic [NUM_UNITS*2-1:0] fmap_mux,
    input logic [4*NUM_UNITS*NUM_UNITS-1:0] fmap_path,
    input logic router_delay_only,
    input logic flush,
    input logic boundary_block,
    input logic [`PG_PC_W-1:0] sr_epc,
    input logic [3:0] sr_cause,
    input logic [31:0] sr_cycles,
    input logic [`PG_NUM_PREDS-1:0] pred_state,
    input logic [31:0] ctrl_read_data,
    input logic dup_enable,
    input logic frontend_enable,
    input logic id_move,
    input logic id_issue,
    input logic id_valid,
    input logic id_illegal,
    input logic id_unrepairable,
    input logic id_mark,
    input logic id_split,
    input logic route_first,
    input logic route_wait,
    input logic route_reroute,
    input logic [`PG_PC_W-1:0] id_pc,
    input logic id_branch,
    input logic [`PG_PC_W-1:0] id_branch_target,
    input logic id_setup,
    input logic id_setup_level,
    input logic [15:0] id_setup_count,
    input logic [`PG_PC_W-1:0] id_setup_start,
    input logic [`PG_PC_W-1:0] id_setup_end,
    input logic id_halt,
    input logic id_reti,
    input logic pipeline_empty,
    input logic [`PG_REG_IDX_W-1:0] ctrl_read_addr,
    input logic [NUM_UNITS-1:0] issue_valid,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input logic [NUM_UNITS*32-1:0] issue_imm,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    input logic [NUM_UNITS-1:0] issue_use_a,
    input logic [NUM_UNITS-1:0] issue_use_b,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    input logic [NUM_UNITS-1:0] issue_capture,
    input logic [NUM_UNITS-1:0] issue_captured,
    input logic [NUM_UNITS*3-1:0] issue_capture_slot,
    input logic [NUM_UNITS-1:0] issue_dup_valid,
    input logic [NUM_UNITS*3-1:0] issue_dup_primary,
    input logic issue_bundle_valid,
    input logic [`PG_PC_W-1:0] issue_pc
);

  localparam int NU = NUM_UNITS;
  localparam int SW = `PG_SLOT_W;
  localparam int RW = `PG_REG_IDX_W;
  localparam int FW = 2 * NU;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the bundle in ID as the checker sees it
  logic [NU*SW-1:0] id_slot_reg;
  logic [NU-1:0] id_mfsr_reg;
  logic [NU-1:0] id_register_write_reg;

  logic [NU*SW-1:0] previous_slot_reg;
  logic [NU-1:0] previous_mfsr_reg;
  logic [NU-1:0] previous_register_write_reg;

  always_ff @(posedge clk) begin
    if (id_move) begin
      id_slot_reg <= if2_bundle;
      id_mfsr_reg <= pre_mfsr;
      id_register_write_reg <= pre_dest_valid & ~pre_dest_load;
    end
    previous_slot_reg <= id_slot_reg;
    previous_mfsr_reg <= id_mfsr_reg;
    previous_register_write_reg <= id_register_write_reg;
  end

  // whether the bundle in ID issued in an earlier cycle, from the packets loaded since it entered
  logic moved_reg;
  logic loaded_reg;
  logic prior_reg;
  logic issued_before;
  logic reset_reg;
  logic held_reg;
  logic enable_reg;
  logic [NU-1:0] previous_dup_valid_reg;
  logic [NU*3-1:0] previous_dup_primary_reg;
  logic [NU-1:0] previous_load_reg;
  logic [NU-1:0] lane_load;

  assign issued_before = !moved_reg && (prior_reg || (loaded_reg && issue_valid != '0));

  always_comb
    for (int u = 0; u < NU; u++)
      lane_load[u] = issue_valid[u] && issue_slot[u*SW+29+:3] == `PG_CLASS_MEM &&
          issue_slot[u*SW+26+:3] < `PG_MEM_STW;

  always_ff @(posedge clk) begin
    moved_reg <= !rst_n || id_move;
    loaded_reg <= rst_n && !hold;
    prior_reg <= rst_n && issued_before;
    reset_reg <= !rst_n;
    held_reg <= rst_n && hold;
    enable_reg <= dup_enable;
    previous_dup_valid_reg <= issue_dup_valid;
    previous_dup_primary_reg <= issue_dup_primary;
    previous_load_reg <= lane_load;
  end

  function automatic logic [SW-1:0] issued_word(logic [SW-1:0] word, logic mfsr);
    return mfsr ? {`PG_CLASS_ALU, `PG_ALU_MOVI, word[25:16], 16'd0} : word;
  endfunction

  function automatic logic duplicable(logic [SW-1:0] word);
    return word[31:29] inside {`PG_CLASS_ALU, `PG_CLASS_SHIFT, `PG_CLASS_MAC};
  endfunction

  // when duplicates issue
  a_dup_cleared_by_reset :
  assert property (reset_reg |-> issue_dup_valid == '0)
  else $error("decode: duplicate lanes %b right after reset", $sampled(issue_dup_valid));

  a_dup_held :
  assert property (held_reg |-> {issue_dup_valid, issue_dup_primary} ==
                   {previous_dup_valid_reg, previous_dup_primary_reg})
  else $error("decode: duplicate lanes changed under a hold");

  a_dup_first_issue_enabled :
  assert property (loaded_reg && issue_dup_valid != '0 |-> enable_reg && !prior_reg)
  else
    $error(
        "decode: duplicates %b outside a first issue cycle with ENABLE", $sampled(issue_dup_valid)
    );

  for (genvar u = 0; u < NU; u++) begin : g_lane
    logic [2:0] primary;
    logic own_ok;
    logic fields_ok;
    logic operator_ok;
    logic paths_ok;
    logic load_ok;

    assign primary = issue_dup_primary[u*3+:3];

    always_comb begin
      own_ok = 1'b0;
      fields_ok = 1'b0;
      load_ok = 1'b1;
      for (int s = 0; s < NU; s++)
      if (s != u && int'(primary) == s) begin
        own_ok = issue_valid[s] && !issue_capture[s] && !issue_captured[s] &&
            duplicable(previous_slot_reg[s*SW+:SW]) &&
            issue_slot[s*SW+:SW] == issued_word(previous_slot_reg[s*SW+:SW], previous_mfsr_reg[s]);
        fields_ok =
            {issue_slot[u*SW+:SW], issue_imm[u*32+:32], issue_read_a[u*RW+:RW],
             issue_read_b[u*RW+:RW], issue_use_a[u], issue_use_b[u], issue_forward_a[u*FW+:FW],
             issue_forward_b[u*FW+:FW]} ==
            {issue_slot[s*SW+:SW], issue_imm[s*32+:32], issue_read_a[s*RW+:RW],
             issue_read_b[s*RW+:RW], issue_use_a[s], issue_use_b[s], issue_forward_a[s*FW+:FW],
             issue_forward_b[s*FW+:FW]};
        load_ok = !(previous_load_reg[u] && previous_register_write_reg[s]);
      end
      case (issue_slot[u*SW+29+:3])
        `PG_CLASS_ALU: operator_ok = UNIT_OPS[3*u+`PG_OPS_ALU] && !fmap_op[3*u+`PG_OPS_ALU];
        `PG_CLASS_SHIFT: operator_ok = UNIT_OPS[3*u+`PG_OPS_SHIFT] && !fmap_op[3*u+`PG_OPS_SHIFT];
        `PG_CLASS_MAC: operator_ok = UNIT_OPS[3*u+`PG_OPS_MAC] && !fmap_op[3*u+`PG_OPS_MAC];
        default: operator_ok = 1'b0;
      endcase
      paths_ok = !(issue_use_a[u] && fmap_mux[2*u]) && !(issue_use_b[u] && fmap_mux[2*u+1]);
      for (int p = 0; p < NU; p++)
      for (int q = 0; q < 2; q++)
      if (issue_forward_a[u*FW+q*NU+p] && fmap_path[((2*u+0)*NU+p)*2+q] ||
          issue_forward_b[u*FW+q*NU+p] && fmap_path[((2*u+1)*NU+p)*2+q])
        paths_ok = 1'b0;
    end

    // where a duplicate issues
    a_dup_lane_free :
    assert property (issue_dup_valid[u] |->
                     !issue_valid[u] && !issue_capture[u] && !issue_captured[u])
    else $error("decode: unit %0d carries a duplicate and a primary or capture", u);

    a_dup_beside_primary :
    assert property (loaded_reg && issue_dup_valid[u] |-> own_ok && fields_ok)
    else $error("decode: duplicate on unit %0d is not beside primary %0d", u, $sampled(primary));

    // no duplicate reaches a faulty element
    a_dup_operator_healthy :
    assert property (issue_dup_valid[u] |-> operator_ok)
    else $error("decode: duplicate on unit %0d needs a missing or faulty operator", u);

    a_dup_paths_healthy :
    assert property (issue_dup_valid[u] |-> paths_ok)
    else $error("decode: duplicate on unit %0d reads over a faulty mux or path", u);

    a_dup_behind_load :
    assert property (loaded_reg && issue_dup_valid[u] |-> load_ok)
    else $error("decode: duplicate on unit %0d writes a register behind the unit's load", u);
  end

endmodule

bind pg_frontend pg_dup_decode_checker #(
    .CORE_ID  (CORE_ID),
    .NUM_UNITS(NUM_UNITS),
    .UNIT_OPS (UNIT_OPS),
    .DUP_EPOCH(DUP_EPOCH)
) u_pg_dup_decode_checker (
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
    .fmap_op(fmap_op),
    .fmap_mux(fmap_mux),
    .fmap_path(fmap_path),
    .router_delay_only(router_delay_only),
    .flush(flush),
    .boundary_block(boundary_block),
    .sr_epc(core_epc),
    .sr_cause(core_cause),
    .sr_cycles(perf_cycles),
    .pred_state(pred_state),
    .ctrl_read_data(ctrl_read_data),
    .dup_enable(dup_enable),
    .frontend_enable(frontend_enable),
    .id_move(id_move),
    .id_issue(id_issue),
    .id_valid(id_valid),
    .id_illegal(id_illegal),
    .id_unrepairable(id_unrepairable),
    .id_mark(id_mark),
    .id_split(id_split),
    .route_first(route_first),
    .route_wait(route_wait),
    .route_reroute(route_reroute),
    .id_pc(id_pc),
    .id_branch(id_branch),
    .id_branch_target(id_branch_target),
    .id_setup(id_setup),
    .id_setup_level(id_setup_level),
    .id_setup_count(id_setup_count),
    .id_setup_start(id_setup_start),
    .id_setup_end(id_setup_end),
    .id_halt(id_halt),
    .id_reti(id_reti),
    .pipeline_empty(pipeline_empty),
    .ctrl_read_addr(ctrl_read_addr),
    .issue_valid(issue_valid),
    .issue_slot(issue_slot),
    .issue_imm(issue_imm),
    .issue_read_a(issue_read_a),
    .issue_read_b(issue_read_b),
    .issue_use_a(issue_use_a),
    .issue_use_b(issue_use_b),
    .issue_forward_a(issue_forward_a),
    .issue_forward_b(issue_forward_b),
    .issue_capture(issue_capture),
    .issue_captured(issue_captured),
    .issue_capture_slot(issue_capture_slot),
    .issue_dup_valid(issue_dup_valid),
    .issue_dup_primary(issue_dup_primary),
    .issue_bundle_valid(issue_bundle_valid),
    .issue_pc(issue_pc)
);
