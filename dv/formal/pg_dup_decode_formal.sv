`include "pg_defs.vh"

// decode with its predecode and static capability, fed by a free fetch stage. CHECK 0: when and
// where duplicates issue, 1: no duplicate reaches a faulty element, 2: the primary decisions with
// duplication on equal those of a second decode with it off, 3: covers
module pg_dup_decode_formal #(
    parameter int NUM_UNITS = 2,
    parameter logic [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}},
    parameter int DUP_EPOCH = `PG_DUP_EPOCH,
    parameter int CHECK = 0
) (
    input logic clk,
    input logic hold,
    input logic external_busy,
    input logic [2:0] core_task_id,
    input logic if2_valid,
    input logic [`PG_PC_W-1:0] if2_pc,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] if2_bundle,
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
    input logic dup_enable
);

  localparam int NU = NUM_UNITS;
  localparam int SW = `PG_SLOT_W;
  localparam int RW = `PG_REG_IDX_W;
  localparam int FW = 2 * NU;

  logic rst_n;
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // predecode and static capability of the bundle in IF2

  logic [NU-1:0] pre_execute;
  logic [NU-1:0] pre_mfsr;
  logic [NU-1:0] pre_predicated;
  logic [NU-1:0] pre_dest_valid;
  logic [NU*RW-1:0] pre_dest_index;
  logic [NU-1:0] pre_dest_load;
  logic [NU-1:0] pre_dest_multiply;
  logic [NU-1:0] pre_read_a_valid;
  logic [NU*RW-1:0] pre_read_a_index;
  logic [NU-1:0] pre_read_b_valid;
  logic [NU*RW-1:0] pre_read_b_index;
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
  logic [NU*`PG_CLASS_W-1:0] if2_class;

  pg_predecode #(
      .NUM_UNITS(NU),
      .NUM_REGS (32),
      .UNIT_OPS (UNIT_OPS)
  ) u_predecode (
      .bundle          (if2_bundle),
      .pc              (if2_pc),
      .slot_execute    (pre_execute),
      .slot_mfsr       (pre_mfsr),
      .slot_predicated (pre_predicated),
      .dest_valid      (pre_dest_valid),
      .dest_index      (pre_dest_index),
      .dest_load       (pre_dest_load),
      .dest_multiply   (pre_dest_multiply),
      .read_a_valid    (pre_read_a_valid),
      .read_a_index    (pre_read_a_index),
      .read_b_valid    (pre_read_b_valid),
      .read_b_index    (pre_read_b_index),
      .pred_write_valid(pre_pred_write_valid),
      .pred_write_index(pre_pred_write_index),
      .immediate       (pre_immediate),
      .illegal         (pre_illegal),
      .ctrl_valid      (pre_ctrl_valid),
      .ctrl_op         (pre_ctrl_op),
      .branch_target   (pre_branch_target),
      .return_address  (pre_return_address),
      .loop_end        (pre_loop_end),
      .loop_level      (pre_loop_level),
      .loop_count      (pre_loop_count)
  );

  always_comb for (int s = 0; s < NU; s++) if2_class[s*3+:3] = if2_bundle[s*SW+29+:3];

  pg_capability #(
      .NUM_UNITS(NU),
      .UNIT_OPS (UNIT_OPS)
  ) u_capability (
      .slot_class    (if2_class),
      .slot_execute  (pre_execute),
      .read_a_valid  (pre_read_a_valid),
      .read_b_valid  (pre_read_b_valid),
      .fmap_op       (fmap_op),
      .fmap_mux      (fmap_mux),
      .static_capable(pre_capable),
      .unrepairable  (pre_unrepairable)
  );

  // decode under proof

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
  logic [RW-1:0] ctrl_read_addr;
  logic [NU-1:0] issue_valid;
  logic [NU*SW-1:0] issue_slot;
  logic [NU*32-1:0] issue_imm;
  logic [NU*RW-1:0] issue_read_a;
  logic [NU*RW-1:0] issue_read_b;
  logic [NU-1:0] issue_use_a;
  logic [NU-1:0] issue_use_b;
  logic [NU*FW-1:0] issue_forward_a;
  logic [NU*FW-1:0] issue_forward_b;
  logic [NU-1:0] issue_capture;
  logic [NU-1:0] issue_captured;
  logic [NU*3-1:0] issue_capture_slot;
  logic [NU-1:0] issue_dup_valid;
  logic [NU*3-1:0] issue_dup_primary;
  logic issue_bundle_valid;
  logic [`PG_PC_W-1:0] issue_pc;

  pg_decode #(
      .CORE_ID  (0),
      .NUM_UNITS(NU),
      .DUP_EPOCH(DUP_EPOCH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hold                (hold),
      .external_busy       (external_busy),
      .core_task_id        (core_task_id),
      .if2_valid           (if2_valid),
      .if2_pc              (if2_pc),
      .if2_bundle          (if2_bundle),
      .pre_execute         (pre_execute),
      .pre_mfsr            (pre_mfsr),
      .pre_predicated      (pre_predicated),
      .pre_dest_valid      (pre_dest_valid),
      .pre_dest_index      (pre_dest_index),
      .pre_dest_load       (pre_dest_load),
      .pre_dest_multiply   (pre_dest_multiply),
      .pre_read_a_valid    (pre_read_a_valid),
      .pre_read_a_index    (pre_read_a_index),
      .pre_read_b_valid    (pre_read_b_valid),
      .pre_read_b_index    (pre_read_b_index),
      .pre_pred_write_valid(pre_pred_write_valid),
      .pre_pred_write_index(pre_pred_write_index),
      .pre_immediate       (pre_immediate),
      .pre_illegal         (pre_illegal),
      .pre_ctrl_valid      (pre_ctrl_valid),
      .pre_ctrl_op         (pre_ctrl_op),
      .pre_branch_target   (pre_branch_target),
      .pre_return_address  (pre_return_address),
      .pre_loop_end        (pre_loop_end),
      .pre_loop_level      (pre_loop_level),
      .pre_loop_count      (pre_loop_count),
      .pre_capable         (pre_capable),
      .pre_unrepairable    (pre_unrepairable),
      .if2_mark            (if2_mark),
      .fmap_path           (fmap_path),
      .router_delay_only   (router_delay_only),
      .flush               (flush),
      .boundary_block      (boundary_block),
      .frontend_enable     (frontend_enable),
      .id_move             (id_move),
      .id_issue            (id_issue),
      .id_valid            (id_valid),
      .id_illegal          (id_illegal),
      .id_unrepairable     (id_unrepairable),
      .id_mark             (id_mark),
      .id_split            (id_split),
      .route_first         (route_first),
      .route_wait          (route_wait),
      .route_reroute       (route_reroute),
      .id_pc               (id_pc),
      .id_branch           (id_branch),
      .id_branch_target    (id_branch_target),
      .id_setup            (id_setup),
      .id_setup_level      (id_setup_level),
      .id_setup_count      (id_setup_count),
      .id_setup_start      (id_setup_start),
      .id_setup_end        (id_setup_end),
      .id_halt             (id_halt),
      .id_reti             (id_reti),
      .pipeline_empty      (pipeline_empty),
      .sr_epc              (sr_epc),
      .sr_cause            (sr_cause),
      .sr_cycles           (sr_cycles),
      .pred_state          (pred_state),
      .ctrl_read_addr      (ctrl_read_addr),
      .ctrl_read_data      (ctrl_read_data),
      .issue_valid         (issue_valid),
      .issue_slot          (issue_slot),
      .issue_imm           (issue_imm),
      .issue_read_a        (issue_read_a),
      .issue_read_b        (issue_read_b),
      .issue_use_a         (issue_use_a),
      .issue_use_b         (issue_use_b),
      .issue_forward_a     (issue_forward_a),
      .issue_forward_b     (issue_forward_b),
      .issue_capture       (issue_capture),
      .issue_captured      (issue_captured),
      .issue_capture_slot  (issue_capture_slot),
      .dup_enable          (dup_enable),
      .issue_dup_valid     (issue_dup_valid),
      .issue_dup_primary   (issue_dup_primary),
      .issue_bundle_valid  (issue_bundle_valid),
      .issue_pc            (issue_pc)
  );

  // the fault map and the router mode change only while the core is halted

  logic [NU*3-1:0] saved_fmap_op;
  logic [NU*2-1:0] saved_fmap_mux;
  logic [4*NU*NU-1:0] saved_fmap_path;
  logic saved_delay_only;

  always @(posedge clk) begin
    saved_fmap_op <= fmap_op;
    saved_fmap_mux <= fmap_mux;
    saved_fmap_path <= fmap_path;
    saved_delay_only <= router_delay_only;
    if (started) begin
      assume ({fmap_op, fmap_mux, fmap_path} == {saved_fmap_op, saved_fmap_mux, saved_fmap_path});
      assume (router_delay_only == saved_delay_only);
    end
  end

  // the bundle in ID as the harness sees it: its slots, MFSR flags and register writes

  logic [NU*SW-1:0] id_slot_reg;
  logic [NU-1:0] id_mfsr_reg;
  logic [NU-1:0] id_register_write_reg;

  always @(posedge clk) begin
    if (id_move) begin
      id_slot_reg <= if2_bundle;
      id_mfsr_reg <= pre_mfsr;
      id_register_write_reg <= pre_dest_valid & ~pre_dest_load;
    end
  end

  // what the cycle before showed: the bundle in ID, whether it had issued in an earlier cycle,
  // whether the RR packet was loaded at the edge between, and each RR lane's load
  logic loaded_reg;
  logic moved_reg;
  logic enable_reg;
  logic reset_reg;
  logic prior_reg;
  logic issued_before;
  logic [NU*SW-1:0] previous_slot_reg;
  logic [NU-1:0] previous_mfsr_reg;
  logic [NU-1:0] previous_register_write_reg;
  logic [NU-1:0] previous_load_reg;
  logic [NU-1:0] previous_dup_valid_reg;
  logic [NU*3-1:0] previous_dup_primary_reg;
  logic [NU-1:0] lane_load;

  always_comb
    for (int u = 0; u < NU; u++)
      lane_load[u] = issue_valid[u] && issue_slot[u*SW+29+:3] == `PG_CLASS_MEM &&
          issue_slot[u*SW+26+:3] < `PG_MEM_STW;

  // a bundle has issued before this cycle when a packet loaded since it entered ID holds lanes
  assign issued_before = !moved_reg && (prior_reg || (loaded_reg && issue_valid != '0));

  always @(posedge clk) begin
    loaded_reg <= rst_n && !hold;
    moved_reg <= !rst_n || id_move;
    enable_reg <= dup_enable;
    reset_reg <= !rst_n;
    prior_reg <= rst_n && issued_before;
    previous_slot_reg <= id_slot_reg;
    previous_mfsr_reg <= id_mfsr_reg;
    previous_register_write_reg <= id_register_write_reg;
    previous_load_reg <= lane_load;
    previous_dup_valid_reg <= issue_dup_valid;
    previous_dup_primary_reg <= issue_dup_primary;
  end

  function automatic logic [SW-1:0] issued_word(logic [SW-1:0] word, logic mfsr);
    return mfsr ? {`PG_CLASS_ALU, `PG_ALU_MOVI, word[25:16], 16'd0} : word;
  endfunction

  function automatic logic duplicable(logic [SW-1:0] word);
    return word[31:29] == `PG_CLASS_ALU || word[31:29] == `PG_CLASS_SHIFT ||
        word[31:29] == `PG_CLASS_MAC;
  endfunction

  // CHECK 0: duplicates only in a bundle's first issue cycle with ENABLE set, on a lane that no
  // primary, reroute or capture uses, beside their primary on its own unit and with its fields
  logic issue_ok;
  always_comb begin
    issue_ok = 1'b1;
    if (reset_reg && issue_dup_valid != '0) issue_ok = 1'b0;
    if (!reset_reg && !loaded_reg &&
        {issue_dup_valid, issue_dup_primary} != {previous_dup_valid_reg, previous_dup_primary_reg})
      issue_ok = 1'b0;
    if (!reset_reg && loaded_reg && issue_dup_valid != '0 && (!enable_reg || prior_reg))
      issue_ok = 1'b0;
    if (!reset_reg && loaded_reg)
      for (int u = 0; u < NU; u++)
      if (issue_dup_valid[u]) begin
        if (issue_valid[u] || issue_capture[u] || issue_captured[u]) issue_ok = 1'b0;
        if (int'(issue_dup_primary[u*3+:3]) >= NU || int'(issue_dup_primary[u*3+:3]) == u)
          issue_ok = 1'b0;
        for (int s = 0; s < NU; s++)
        if (s != u && int'(issue_dup_primary[u*3+:3]) == s) begin
          if (!issue_valid[s] || issue_capture[s] || issue_captured[s]) issue_ok = 1'b0;
          if (!duplicable(previous_slot_reg[s*SW+:SW])) issue_ok = 1'b0;
          if (issue_slot[s*SW+:SW] != issued_word(
                  previous_slot_reg[s*SW+:SW], previous_mfsr_reg[s]
              ))
            issue_ok = 1'b0;
          if (issue_slot[u*SW+:SW] != issue_slot[s*SW+:SW] ||
              issue_imm[u*32+:32] != issue_imm[s*32+:32] ||
              issue_read_a[u*RW+:RW] != issue_read_a[s*RW+:RW] ||
              issue_read_b[u*RW+:RW] != issue_read_b[s*RW+:RW] ||
              issue_use_a[u] != issue_use_a[s] || issue_use_b[u] != issue_use_b[s] ||
              issue_forward_a[u*FW+:FW] != issue_forward_a[s*FW+:FW] ||
              issue_forward_b[u*FW+:FW] != issue_forward_b[s*FW+:FW])
            issue_ok = 1'b0;
        end
      end
  end

  // CHECK 1: the duplicate's operator, the read-port muxes of the operands it reads and every
  // forwarding path it takes are healthy on its unit, and it writes no register behind a load
  logic fault_ok;
  always_comb begin
    fault_ok = 1'b1;
    if (!reset_reg)
      for (int u = 0; u < NU; u++)
      if (issue_dup_valid[u]) begin
        case (issue_slot[u*SW+29+:3])
          `PG_CLASS_ALU:
          if (!UNIT_OPS[3*u+`PG_OPS_ALU] || fmap_op[3*u+`PG_OPS_ALU]) fault_ok = 1'b0;
          `PG_CLASS_SHIFT:
          if (!UNIT_OPS[3*u+`PG_OPS_SHIFT] || fmap_op[3*u+`PG_OPS_SHIFT]) fault_ok = 1'b0;
          `PG_CLASS_MAC:
          if (!UNIT_OPS[3*u+`PG_OPS_MAC] || fmap_op[3*u+`PG_OPS_MAC]) fault_ok = 1'b0;
          default: fault_ok = 1'b0;
        endcase
        if (issue_use_a[u] && fmap_mux[2*u]) fault_ok = 1'b0;
        if (issue_use_b[u] && fmap_mux[2*u+1]) fault_ok = 1'b0;
        for (int p = 0; p < NU; p++)
        for (int q = 0; q < 2; q++) begin
          if (issue_forward_a[u*FW+q*NU+p] && fmap_path[((2*u+0)*NU+p)*2+q]) fault_ok = 1'b0;
          if (issue_forward_b[u*FW+q*NU+p] && fmap_path[((2*u+1)*NU+p)*2+q]) fault_ok = 1'b0;
        end
        for (int s = 0; s < NU; s++)
        if (loaded_reg && int'(issue_dup_primary[u*3+:3]) == s && previous_load_reg[u] &&
            previous_register_write_reg[s])
          fault_ok = 1'b0;
      end
  end

  // covers: a duplicate with a forwarded operand and on a load-store unit right after its load,
  // beside a split from three units up and beside a reroute, which takes four units, from four
  logic reroute_reg;
  always @(posedge clk) reroute_reg <= route_reroute;

  logic forwarded_dup;
  logic after_load_dup;
  always_comb begin
    forwarded_dup  = 1'b0;
    after_load_dup = 1'b0;
    for (int u = 0; u < NU; u++) begin
      if (issue_dup_valid[u] && {issue_forward_a[u*FW+:FW], issue_forward_b[u*FW+:FW]} != '0)
        forwarded_dup = 1'b1;
      if (issue_dup_valid[u] && previous_load_reg[u] && loaded_reg) after_load_dup = 1'b1;
    end
  end

  // CHECK 2: a second decode with duplication off, on the same inputs
  logic miter_ok;

  if (CHECK == 2) begin : g_miter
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
        .CORE_ID  (0),
        .NUM_UNITS(NU),
        .DUP_EPOCH(DUP_EPOCH)
    ) off (
        .clk                 (clk),
        .rst_n               (rst_n),
        .hold                (hold),
        .external_busy       (external_busy),
        .core_task_id        (core_task_id),
        .if2_valid           (if2_valid),
        .if2_pc              (if2_pc),
        .if2_bundle          (if2_bundle),
        .pre_execute         (pre_execute),
        .pre_mfsr            (pre_mfsr),
        .pre_predicated      (pre_predicated),
        .pre_dest_valid      (pre_dest_valid),
        .pre_dest_index      (pre_dest_index),
        .pre_dest_load       (pre_dest_load),
        .pre_dest_multiply   (pre_dest_multiply),
        .pre_read_a_valid    (pre_read_a_valid),
        .pre_read_a_index    (pre_read_a_index),
        .pre_read_b_valid    (pre_read_b_valid),
        .pre_read_b_index    (pre_read_b_index),
        .pre_pred_write_valid(pre_pred_write_valid),
        .pre_pred_write_index(pre_pred_write_index),
        .pre_immediate       (pre_immediate),
        .pre_illegal         (pre_illegal),
        .pre_ctrl_valid      (pre_ctrl_valid),
        .pre_ctrl_op         (pre_ctrl_op),
        .pre_branch_target   (pre_branch_target),
        .pre_return_address  (pre_return_address),
        .pre_loop_end        (pre_loop_end),
        .pre_loop_level      (pre_loop_level),
        .pre_loop_count      (pre_loop_count),
        .pre_capable         (pre_capable),
        .pre_unrepairable    (pre_unrepairable),
        .if2_mark            (if2_mark),
        .fmap_path           (fmap_path),
        .router_delay_only   (router_delay_only),
        .flush               (flush),
        .boundary_block      (boundary_block),
        .frontend_enable     (off_frontend_enable),
        .id_move             (off_id_move),
        .id_issue            (off_id_issue),
        .id_valid            (off_id_valid),
        .id_illegal          (off_id_illegal),
        .id_unrepairable     (off_id_unrepairable),
        .id_mark             (off_id_mark),
        .id_split            (off_id_split),
        .route_first         (off_route_first),
        .route_wait          (off_route_wait),
        .route_reroute       (off_route_reroute),
        .id_pc               (off_id_pc),
        .id_branch           (off_id_branch),
        .id_branch_target    (off_id_branch_target),
        .id_setup            (off_id_setup),
        .id_setup_level      (off_id_setup_level),
        .id_setup_count      (off_id_setup_count),
        .id_setup_start      (off_id_setup_start),
        .id_setup_end        (off_id_setup_end),
        .id_halt             (off_id_halt),
        .id_reti             (off_id_reti),
        .pipeline_empty      (off_pipeline_empty),
        .sr_epc              (sr_epc),
        .sr_cause            (sr_cause),
        .sr_cycles           (sr_cycles),
        .pred_state          (pred_state),
        .ctrl_read_addr      (off_ctrl_read_addr),
        .ctrl_read_data      (ctrl_read_data),
        .issue_valid         (off_issue_valid),
        .issue_slot          (off_issue_slot),
        .issue_imm           (off_issue_imm),
        .issue_read_a        (off_issue_read_a),
        .issue_read_b        (off_issue_read_b),
        .issue_use_a         (off_issue_use_a),
        .issue_use_b         (off_issue_use_b),
        .issue_forward_a     (off_issue_forward_a),
        .issue_forward_b     (off_issue_forward_b),
        .issue_capture       (off_issue_capture),
        .issue_captured      (off_issue_captured),
        .issue_capture_slot  (off_issue_capture_slot),
        .dup_enable          (1'b0),
        .issue_dup_valid     (off_issue_dup_valid),
        .issue_dup_primary   (off_issue_dup_primary),
        .issue_bundle_valid  (off_issue_bundle_valid),
        .issue_pc            (off_issue_pc)
    );

    // both copies start from one state, so every register of decode starts equal in the two
    always @(posedge clk)
      if (!started) begin
        assume (off.id_valid_reg == dut.id_valid_reg);
        assume (off.id_pc_reg == dut.id_pc_reg);
        assume (off.id_slot_reg == dut.id_slot_reg);
        assume (off.id_execute_reg == dut.id_execute_reg);
        assume (off.id_mfsr_reg == dut.id_mfsr_reg);
        assume (off.id_predicated_reg == dut.id_predicated_reg);
        assume (off.id_dest_valid_reg == dut.id_dest_valid_reg);
        assume (off.id_dest_index_reg == dut.id_dest_index_reg);
        assume (off.id_dest_load_reg == dut.id_dest_load_reg);
        assume (off.id_dest_multiply_reg == dut.id_dest_multiply_reg);
        assume (off.id_read_a_valid_reg == dut.id_read_a_valid_reg);
        assume (off.id_read_a_index_reg == dut.id_read_a_index_reg);
        assume (off.id_read_b_valid_reg == dut.id_read_b_valid_reg);
        assume (off.id_read_b_index_reg == dut.id_read_b_index_reg);
        assume (off.id_pred_write_valid_reg == dut.id_pred_write_valid_reg);
        assume (off.id_pred_write_index_reg == dut.id_pred_write_index_reg);
        assume (off.id_immediate_reg == dut.id_immediate_reg);
        assume (off.id_illegal_reg == dut.id_illegal_reg);
        assume (off.id_ctrl_valid_reg == dut.id_ctrl_valid_reg);
        assume (off.id_ctrl_op_reg == dut.id_ctrl_op_reg);
        assume (off.id_branch_target_reg == dut.id_branch_target_reg);
        assume (off.id_return_reg == dut.id_return_reg);
        assume (off.id_loop_end_reg == dut.id_loop_end_reg);
        assume (off.id_loop_level_reg == dut.id_loop_level_reg);
        assume (off.id_loop_count_reg == dut.id_loop_count_reg);
        assume (off.id_capable_reg == dut.id_capable_reg);
        assume (off.id_unrepairable_reg == dut.id_unrepairable_reg);
        assume (off.id_mark_reg == dut.id_mark_reg);
        assume (off.issue_valid_reg == dut.issue_valid_reg);
        assume (off.issue_slot_reg == dut.issue_slot_reg);
        assume (off.issue_imm_reg == dut.issue_imm_reg);
        assume (off.issue_read_a_reg == dut.issue_read_a_reg);
        assume (off.issue_read_b_reg == dut.issue_read_b_reg);
        assume (off.issue_use_a_reg == dut.issue_use_a_reg);
        assume (off.issue_use_b_reg == dut.issue_use_b_reg);
        assume (off.issue_capture_reg == dut.issue_capture_reg);
        assume (off.issue_captured_reg == dut.issue_captured_reg);
        assume (off.issue_capture_slot_reg == dut.issue_capture_slot_reg);
        assume (off.issue_forward_a_reg == dut.issue_forward_a_reg);
        assume (off.issue_forward_b_reg == dut.issue_forward_b_reg);
        assume (off.issue_bundle_valid_reg == dut.issue_bundle_valid_reg);
        assume (off.issue_dup_valid_reg == dut.issue_dup_valid_reg);
        assume (off.issue_dup_primary_reg == dut.issue_dup_primary_reg);
        assume (off.issue_pc_reg == dut.issue_pc_reg);
        assume (off.kept_branch_reg == dut.kept_branch_reg);
        assume (off.kept_target_reg == dut.kept_target_reg);
        assume (off.kept_setup_reg == dut.kept_setup_reg);
        assume (off.kept_count_reg == dut.kept_count_reg);
        assume (off.kept_halt_reg == dut.kept_halt_reg);
        assume (off.kept_reti_reg == dut.kept_reti_reg);
        assume (off.kept_cycles_reg == dut.kept_cycles_reg);
        assume (off.u_router.pending_reg == dut.u_router.pending_reg);
        assume (off.u_scoreboard.rr_write_reg == dut.u_scoreboard.rr_write_reg);
        assume (off.u_scoreboard.rr_load_reg == dut.u_scoreboard.rr_load_reg);
        assume (off.u_scoreboard.rr_multiply_reg == dut.u_scoreboard.rr_multiply_reg);
        assume (off.u_scoreboard.rr_predicated_reg == dut.u_scoreboard.rr_predicated_reg);
        assume (off.u_scoreboard.rr_index_reg == dut.u_scoreboard.rr_index_reg);
        assume (off.u_scoreboard.rr_pred_write_reg == dut.u_scoreboard.rr_pred_write_reg);
        assume (off.u_scoreboard.rr_pred_index_reg == dut.u_scoreboard.rr_pred_index_reg);
        assume (off.u_scoreboard.ex1_valid_reg == dut.u_scoreboard.ex1_valid_reg);
        assume (off.u_scoreboard.ex1_write_reg == dut.u_scoreboard.ex1_write_reg);
        assume (off.u_scoreboard.ex1_load_reg == dut.u_scoreboard.ex1_load_reg);
        assume (off.u_scoreboard.ex1_predicated_reg == dut.u_scoreboard.ex1_predicated_reg);
        assume (off.u_scoreboard.ex1_index_reg == dut.u_scoreboard.ex1_index_reg);
        assume (off.u_scoreboard.ex1_pred_write_reg == dut.u_scoreboard.ex1_pred_write_reg);
        assume (off.u_scoreboard.ex1_pred_index_reg == dut.u_scoreboard.ex1_pred_index_reg);
        assume (off.u_scoreboard.ex2_valid_reg == dut.u_scoreboard.ex2_valid_reg);
        assume (off.u_scoreboard.ex2_write_reg == dut.u_scoreboard.ex2_write_reg);
        assume (off.u_scoreboard.ex2_load_reg == dut.u_scoreboard.ex2_load_reg);
        assume (off.u_scoreboard.ex2_index_reg == dut.u_scoreboard.ex2_index_reg);
        assume (off.u_scoreboard.ex3_valid_reg == dut.u_scoreboard.ex3_valid_reg);
        assume (off.u_scoreboard.ex3_write_reg == dut.u_scoreboard.ex3_write_reg);
        assume (off.u_scoreboard.ex3_index_reg == dut.u_scoreboard.ex3_index_reg);
        assume (off.u_dup_choice.epoch_count_reg == dut.u_dup_choice.epoch_count_reg);
        assume (off.u_dup_choice.rotation_reg == dut.u_dup_choice.rotation_reg);
        assume (off.u_dup_choice.start_mask_reg == dut.u_dup_choice.start_mask_reg);
      end

    // ID, interlock and the router's decisions
    logic control_same;
    assign control_same =
        {off_frontend_enable, off_id_move, off_id_issue, off_id_valid, off_id_illegal,
         off_id_unrepairable, off_id_mark, off_id_split, off_route_first, off_route_wait,
         off_route_reroute, off_id_pc, off_id_branch, off_id_branch_target, off_id_setup,
         off_id_setup_level, off_id_setup_count, off_id_setup_start, off_id_setup_end, off_id_halt,
         off_id_reti, off_pipeline_empty, off_ctrl_read_addr, off_issue_bundle_valid,
             off_issue_pc} ==
        {frontend_enable, id_move, id_issue, id_valid, id_illegal, id_unrepairable, id_mark,
         id_split, route_first, route_wait, route_reroute, id_pc, id_branch, id_branch_target,
         id_setup, id_setup_level, id_setup_count, id_setup_start, id_setup_end, id_halt, id_reti,
         pipeline_empty, ctrl_read_addr, issue_bundle_valid, issue_pc};

    logic router_same;
    assign router_same =
        {off.unit_select, off.unit_captured, off.slot_capture, off.slot_pending, off.split,
         off.route_done, off.id_stall} ==
        {dut.unit_select, dut.unit_captured, dut.slot_capture, dut.slot_pending, dut.split,
         dut.route_done, dut.id_stall};

    // scoreboard entries: flags exactly, tags where their flag is set
    logic scoreboard_same;
    always_comb begin
      scoreboard_same =
          {off.u_scoreboard.rr_write_reg, off.u_scoreboard.rr_load_reg,
           off.u_scoreboard.rr_pred_write_reg, off.u_scoreboard.ex1_valid_reg,
           off.u_scoreboard.ex1_write_reg, off.u_scoreboard.ex1_load_reg,
           off.u_scoreboard.ex1_pred_write_reg, off.u_scoreboard.ex2_valid_reg,
           off.u_scoreboard.ex2_write_reg, off.u_scoreboard.ex2_load_reg,
           off.u_scoreboard.ex3_valid_reg, off.u_scoreboard.ex3_write_reg} ==
          {dut.u_scoreboard.rr_write_reg, dut.u_scoreboard.rr_load_reg,
           dut.u_scoreboard.rr_pred_write_reg, dut.u_scoreboard.ex1_valid_reg,
           dut.u_scoreboard.ex1_write_reg, dut.u_scoreboard.ex1_load_reg,
           dut.u_scoreboard.ex1_pred_write_reg, dut.u_scoreboard.ex2_valid_reg,
           dut.u_scoreboard.ex2_write_reg, dut.u_scoreboard.ex2_load_reg,
           dut.u_scoreboard.ex3_valid_reg, dut.u_scoreboard.ex3_write_reg};
      for (int u = 0; u < NU; u++) begin
        if (off.u_scoreboard.rr_write_reg[u] &&
            {off.u_scoreboard.rr_index_reg[u*RW+:RW], off.u_scoreboard.rr_multiply_reg[u],
             off.u_scoreboard.rr_predicated_reg[u]} !=
            {dut.u_scoreboard.rr_index_reg[u*RW+:RW], dut.u_scoreboard.rr_multiply_reg[u],
             dut.u_scoreboard.rr_predicated_reg[u]})
          scoreboard_same = 1'b0;
        if (off.u_scoreboard.rr_pred_write_reg[u] &&
            off.u_scoreboard.rr_pred_index_reg[u*3+:3] !=
            dut.u_scoreboard.rr_pred_index_reg[u*3+:3])
          scoreboard_same = 1'b0;
        if (off.u_scoreboard.ex1_write_reg[u] &&
            {off.u_scoreboard.ex1_index_reg[u*RW+:RW], off.u_scoreboard.ex1_predicated_reg[u]} !=
            {dut.u_scoreboard.ex1_index_reg[u*RW+:RW], dut.u_scoreboard.ex1_predicated_reg[u]})
          scoreboard_same = 1'b0;
        if (off.u_scoreboard.ex1_pred_write_reg[u] &&
            off.u_scoreboard.ex1_pred_index_reg[u*3+:3] !=
            dut.u_scoreboard.ex1_pred_index_reg[u*3+:3])
          scoreboard_same = 1'b0;
        if (off.u_scoreboard.ex2_write_reg[u] &&
            off.u_scoreboard.ex2_index_reg[u*RW+:RW] != dut.u_scoreboard.ex2_index_reg[u*RW+:RW])
          scoreboard_same = 1'b0;
        if (off.u_scoreboard.ex3_write_reg[u] &&
            off.u_scoreboard.ex3_index_reg[u*RW+:RW] != dut.u_scoreboard.ex3_index_reg[u*RW+:RW])
          scoreboard_same = 1'b0;
      end
    end

    // the packet: valid and capture flags exactly, the fields of every primary or capturing lane
    logic packet_same;
    always_comb begin
      packet_same = {off_issue_valid, off_issue_capture, off_issue_captured} ==
          {issue_valid, issue_capture, issue_captured};
      for (int u = 0; u < NU; u++)
      if (off_issue_valid[u] || off_issue_capture[u])
        if ({off_issue_slot[u*SW+:SW], off_issue_imm[u*32+:32], off_issue_read_a[u*RW+:RW],
             off_issue_read_b[u*RW+:RW], off_issue_use_a[u], off_issue_use_b[u],
             off_issue_forward_a[u*FW+:FW], off_issue_forward_b[u*FW+:FW],
             off_issue_capture_slot[u*3+:3]} !=
            {issue_slot[u*SW+:SW], issue_imm[u*32+:32], issue_read_a[u*RW+:RW],
             issue_read_b[u*RW+:RW], issue_use_a[u], issue_use_b[u],
             issue_forward_a[u*FW+:FW], issue_forward_b[u*FW+:FW],
             issue_capture_slot[u*3+:3]})
          packet_same = 1'b0;
    end

    // Every register below is equal in the two copies. The packet fields and the scoreboard tags
    // are left to the checks above, which compare them only where they are used. These equalities
    // are asserted with the outputs, because the prover needs them as an invariant.
    logic state_same;
    always_comb begin
      state_same = {off.id_valid_reg, off.id_pc_reg, off.id_slot_reg, off.id_execute_reg,
          off.id_mfsr_reg, off.id_predicated_reg, off.id_dest_valid_reg, off.id_dest_index_reg,
          off.id_dest_load_reg, off.id_dest_multiply_reg, off.id_read_a_valid_reg,
          off.id_read_a_index_reg, off.id_read_b_valid_reg, off.id_read_b_index_reg,
          off.id_pred_write_valid_reg, off.id_pred_write_index_reg, off.id_immediate_reg,
          off.id_illegal_reg, off.id_ctrl_valid_reg, off.id_ctrl_op_reg, off.id_branch_target_reg,
          off.id_return_reg, off.id_loop_end_reg, off.id_loop_level_reg, off.id_loop_count_reg,
          off.id_capable_reg, off.id_unrepairable_reg, off.id_mark_reg, off.kept_branch_reg,
          off.kept_target_reg, off.kept_setup_reg, off.kept_count_reg, off.kept_halt_reg,
          off.kept_reti_reg, off.kept_cycles_reg, off.u_router.pending_reg,
          off.u_scoreboard.rr_write_reg, off.u_scoreboard.rr_load_reg,
          off.u_scoreboard.rr_pred_write_reg, off.u_scoreboard.ex1_valid_reg,
          off.u_scoreboard.ex1_write_reg, off.u_scoreboard.ex1_load_reg,
          off.u_scoreboard.ex1_pred_write_reg, off.u_scoreboard.ex2_valid_reg,
          off.u_scoreboard.ex2_write_reg, off.u_scoreboard.ex2_load_reg,
          off.u_scoreboard.ex3_valid_reg, off.u_scoreboard.ex3_write_reg,
          off.u_dup_choice.epoch_count_reg, off.u_dup_choice.rotation_reg,
          off.u_dup_choice.start_mask_reg, off.issue_valid_reg, off.issue_capture_reg,
          off.issue_captured_reg, off.issue_bundle_valid_reg, off.issue_pc_reg} ==
          {dut.id_valid_reg, dut.id_pc_reg, dut.id_slot_reg, dut.id_execute_reg, dut.id_mfsr_reg,
              dut.id_predicated_reg, dut.id_dest_valid_reg, dut.id_dest_index_reg,
              dut.id_dest_load_reg, dut.id_dest_multiply_reg, dut.id_read_a_valid_reg,
              dut.id_read_a_index_reg, dut.id_read_b_valid_reg, dut.id_read_b_index_reg,
              dut.id_pred_write_valid_reg, dut.id_pred_write_index_reg, dut.id_immediate_reg,
              dut.id_illegal_reg, dut.id_ctrl_valid_reg, dut.id_ctrl_op_reg,
              dut.id_branch_target_reg, dut.id_return_reg, dut.id_loop_end_reg,
              dut.id_loop_level_reg, dut.id_loop_count_reg, dut.id_capable_reg,
              dut.id_unrepairable_reg, dut.id_mark_reg, dut.kept_branch_reg, dut.kept_target_reg,
              dut.kept_setup_reg, dut.kept_count_reg, dut.kept_halt_reg, dut.kept_reti_reg,
              dut.kept_cycles_reg, dut.u_router.pending_reg, dut.u_scoreboard.rr_write_reg,
              dut.u_scoreboard.rr_load_reg, dut.u_scoreboard.rr_pred_write_reg,
              dut.u_scoreboard.ex1_valid_reg, dut.u_scoreboard.ex1_write_reg,
              dut.u_scoreboard.ex1_load_reg, dut.u_scoreboard.ex1_pred_write_reg,
              dut.u_scoreboard.ex2_valid_reg, dut.u_scoreboard.ex2_write_reg,
              dut.u_scoreboard.ex2_load_reg, dut.u_scoreboard.ex3_valid_reg,
              dut.u_scoreboard.ex3_write_reg, dut.u_dup_choice.epoch_count_reg,
              dut.u_dup_choice.rotation_reg, dut.u_dup_choice.start_mask_reg, dut.issue_valid_reg,
              dut.issue_capture_reg, dut.issue_captured_reg, dut.issue_bundle_valid_reg,
              dut.issue_pc_reg};
      if (off.issue_dup_valid_reg != '0) state_same = 1'b0;
      // a valid bundle in ID has no executing operation in an idle slot
      if (dut.id_valid_reg && (dut.id_execute_reg & dut.slot_idle) != '0) state_same = 1'b0;
    end

    assign miter_ok = control_same && router_same && scoreboard_same && packet_same &&
        off_issue_dup_valid == '0 && state_same;
  end else begin : g_single
    assign miter_ok = 1'b1;
  end

  always @(posedge clk) begin
    if (started) begin
      if (CHECK == 0) assert (issue_ok);
      if (CHECK == 1) assert (fault_ok);
      if (CHECK == 2) assert (miter_ok);
      if (CHECK == 3) begin
        cover (forwarded_dup);
        cover (after_load_dup);
        if (NU > 2) cover (issue_dup_valid != '0 && issue_capture != '0);
        if (NU > 3) cover (issue_dup_valid != '0 && reroute_reg);
      end
    end
  end

endmodule
