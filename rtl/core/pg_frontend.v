`include "pg_defs.vh"

module pg_frontend #(
    parameter CORE_ID = 0,
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}},
    parameter DUP_EPOCH = `PG_DUP_EPOCH
) (
    input wire clk,
    input wire rst_n,
    input wire core_start,
    input wire [`PG_PC_W-1:0] core_entry,
    input wire [`PG_PC_W-1:0] core_vbase,
    input wire core_halt_req,
    input wire [2:0] core_task_id,
    output wire core_running,
    output wire core_halted,
    output wire core_exception,
    output wire [`PG_PC_W-1:0] core_epc,
    output wire [3:0] core_cause,
    input wire irq_valid,
    input wire [`PG_IRQ_SRC_W-1:0] irq_source,
    output wire irq_take,
    output wire [`PG_IRQ_SRC_W-1:0] irq_take_source,
    input wire dbg_resume,
    input wire dbg_step,
    input wire [`PG_NUM_BREAKPOINTS-1:0] dbg_bp_enable,
    input wire [`PG_NUM_BREAKPOINTS*`PG_PC_W-1:0] dbg_bp_addr,
    output wire [1:0] dbg_halt_reason,
    output wire [1:0] dbg_bp_hit,
    output wire [`PG_PC_W-1:0] dbg_pc,
    input wire debug_write,
    input wire [5:0] debug_index,
    input wire [15:0] debug_wdata,
    output reg [31:0] debug_rdata,
    output wire [31:0] perf_cycles,
    output wire [31:0] perf_bundles,
    output wire [31:0] perf_interlock,
    input wire [NUM_UNITS*3-1:0] fmap_op,
    input wire [NUM_UNITS*2-1:0] fmap_mux,
    input wire [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    input wire router_delay_only,
    output wire [31:0] perf_reroutes,
    output wire [31:0] perf_fallback,
    output wire [31:0] perf_fallback_unmarked,
    input wire hold,
    output wire [NUM_UNITS-1:0] issue_valid,
    output wire [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    output wire [NUM_UNITS*32-1:0] issue_imm,
    output wire [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    output wire [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    output wire [NUM_UNITS-1:0] issue_use_a,
    output wire [NUM_UNITS-1:0] issue_use_b,
    output wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    output wire [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    output wire [NUM_UNITS-1:0] issue_capture,
    output wire [NUM_UNITS-1:0] issue_captured,
    output wire [NUM_UNITS*3-1:0] issue_capture_slot,
    input wire dup_enable,
    output wire [NUM_UNITS-1:0] issue_dup_valid,
    output wire [NUM_UNITS*3-1:0] issue_dup_primary,
    output wire issue_bundle_valid,
    output wire [`PG_PC_W-1:0] issue_pc,
    input wire [`PG_NUM_PREDS-1:0] pred_state,
    output wire [`PG_REG_IDX_W-1:0] ctrl_read_addr,
    input wire [31:0] ctrl_read_data,
    input wire s_ptcm_req_valid,
    output wire s_ptcm_req_ready,
    input wire [`PG_BUS_AW-1:0] s_ptcm_req_addr,
    input wire s_ptcm_req_write,
    input wire [`PG_BUS_LEN_W-1:0] s_ptcm_req_len,
    input wire s_ptcm_req_last,
    input wire [`PG_BUS_DW-1:0] s_ptcm_req_wdata,
    input wire [`PG_BUS_SW-1:0] s_ptcm_req_wstrb,
    output wire s_ptcm_rsp_valid,
    input wire s_ptcm_rsp_ready,
    output wire [`PG_BUS_DW-1:0] s_ptcm_rsp_rdata,
    output wire [2-1:0] s_ptcm_rsp_err,
    output wire s_ptcm_rsp_last
);

  localparam BUNDLE_W = NUM_UNITS * `PG_SLOT_W;
  localparam RW = `PG_REG_IDX_W;

  wire                                fetch_enable;
  wire [                `PG_PC_W-1:0] fetch_address;
  wire [                BUNDLE_W-1:0] fetch_bundle;
  wire                                fetch_mark;
  wire                                external_busy;

  wire                                if2_valid;
  wire [                `PG_PC_W-1:0] if2_pc;
  wire [                BUNDLE_W-1:0] if2_bundle;
  wire                                if2_mark;

  wire [               NUM_UNITS-1:0] pre_execute;
  wire [               NUM_UNITS-1:0] pre_mfsr;
  wire [               NUM_UNITS-1:0] pre_predicated;
  wire [               NUM_UNITS-1:0] pre_dest_valid;
  wire [            NUM_UNITS*RW-1:0] pre_dest_index;
  wire [               NUM_UNITS-1:0] pre_dest_load;
  wire [               NUM_UNITS-1:0] pre_dest_multiply;
  wire [               NUM_UNITS-1:0] pre_read_a_valid;
  wire [            NUM_UNITS*RW-1:0] pre_read_a_index;
  wire [               NUM_UNITS-1:0] pre_read_b_valid;
  wire [            NUM_UNITS*RW-1:0] pre_read_b_index;
  wire [               NUM_UNITS-1:0] pre_pred_write_valid;
  wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] pre_pred_write_index;
  wire [            NUM_UNITS*32-1:0] pre_immediate;
  wire                                pre_illegal;
  wire [     NUM_UNITS*NUM_UNITS-1:0] pre_capable;
  wire                                pre_unrepairable;
  wire                                pre_ctrl_valid;
  wire [                         2:0] pre_ctrl_op;
  wire [                `PG_PC_W-1:0] pre_branch_target;
  wire [                `PG_PC_W-1:0] pre_return_address;
  wire [                `PG_PC_W-1:0] pre_loop_end;
  wire                                pre_loop_level;
  wire [                        15:0] pre_loop_count;

  wire                                frontend_enable;
  wire                                boundary_block;
  wire                                id_move;
  wire                                id_issue;
  wire                                id_valid;
  wire                                id_illegal;
  wire                                id_unrepairable;
  wire                                id_mark;
  wire                                id_split;
  wire                                route_first;
  wire                                route_wait;
  wire                                route_reroute;
  wire                                id_exception;
  wire                                id_fault;
  wire                                id_stop;
  wire                                id_interrupt;
  wire [                `PG_PC_W-1:0] vector_target;
  wire [                `PG_PC_W-1:0] id_pc;
  wire                                id_branch;
  wire [                `PG_PC_W-1:0] id_branch_target;
  wire                                id_setup;
  wire                                id_setup_level;
  wire [                        15:0] id_setup_count;
  wire [                `PG_PC_W-1:0] id_setup_start;
  wire [                `PG_PC_W-1:0] id_setup_end;
  wire                                id_halt;
  wire                                id_reti;
  wire                                pipeline_empty;
  wire                                flush;

  wire                                run_state;
  wire                                run_start;
  wire                                run_resume;
  wire [                         1:0] taken_valid;
  wire                                reti_effect;
  wire                                interrupt_mask;
  wire [                         1:0] loop_active;
  wire [              2*`PG_PC_W-1:0] loop_start;
  wire [              2*`PG_PC_W-1:0] loop_finish;
  wire [                        31:0] loop_count;

  // marks are set by the rebinding engine, which has no port here yet
  pg_ptcm #(
      .NUM_UNITS(NUM_UNITS)
  ) u_ptcm (
      .clk             (clk),
      .rst_n           (rst_n),
      .fetch_enable    (fetch_enable),
      .fetch_address   (fetch_address),
      .fetch_bundle    (fetch_bundle),
      .fetch_mark      (fetch_mark),
      .external_busy   (external_busy),
      .mark_set        (1'b0),
      .mark_index      ({`PG_PC_W{1'b0}}),
      .s_ptcm_req_valid(s_ptcm_req_valid),
      .s_ptcm_req_ready(s_ptcm_req_ready),
      .s_ptcm_req_addr (s_ptcm_req_addr),
      .s_ptcm_req_write(s_ptcm_req_write),
      .s_ptcm_req_len  (s_ptcm_req_len),
      .s_ptcm_req_last (s_ptcm_req_last),
      .s_ptcm_req_wdata(s_ptcm_req_wdata),
      .s_ptcm_req_wstrb(s_ptcm_req_wstrb),
      .s_ptcm_rsp_valid(s_ptcm_rsp_valid),
      .s_ptcm_rsp_ready(s_ptcm_rsp_ready),
      .s_ptcm_rsp_rdata(s_ptcm_rsp_rdata),
      .s_ptcm_rsp_err  (s_ptcm_rsp_err),
      .s_ptcm_rsp_last (s_ptcm_rsp_last)
  );

  pg_fetch #(
      .NUM_UNITS(NUM_UNITS)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_start      (core_start),
      .core_entry      (core_entry),
      .core_running    (core_running),
      .core_halted     (core_halted),
      .dbg_resume      (dbg_resume),
      .dbg_step        (dbg_step),
      .run_state       (run_state),
      .run_start       (run_start),
      .run_resume      (run_resume),
      .hold            (hold),
      .fetch_enable    (fetch_enable),
      .fetch_address   (fetch_address),
      .fetch_bundle    (fetch_bundle),
      .fetch_mark      (fetch_mark),
      .if2_valid       (if2_valid),
      .if2_pc          (if2_pc),
      .if2_bundle      (if2_bundle),
      .if2_mark        (if2_mark),
      .id_move         (id_move),
      .id_issue        (id_issue),
      .id_vector       (id_exception || id_interrupt),
      .id_vector_target(vector_target),
      .id_stop         (id_stop),
      .id_fault        (id_fault),
      .id_pc           (id_pc),
      .id_branch       (id_branch),
      .id_branch_target(id_branch_target),
      .id_setup        (id_setup),
      .id_setup_level  (id_setup_level),
      .id_setup_count  (id_setup_count),
      .id_setup_start  (id_setup_start),
      .id_setup_end    (id_setup_end),
      .id_halt         (id_halt),
      .id_reti         (id_reti),
      .pipeline_empty  (pipeline_empty),
      .flush           (flush),
      .taken_valid     (taken_valid),
      .reti_effect     (reti_effect),
      .debug_write     (debug_write),
      .debug_index     (debug_index),
      .debug_wdata     (debug_wdata),
      .resume_pc       (dbg_pc),
      .loop_active     (loop_active),
      .loop_start      (loop_start),
      .loop_finish     (loop_finish),
      .loop_count      (loop_count)
  );

  pg_predecode #(
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS (NUM_REGS),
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

  // operation class of every slot
  wire [NUM_UNITS*`PG_CLASS_W-1:0] if2_class;

  genvar s;
  generate
    for (s = 0; s < NUM_UNITS; s = s + 1) begin : g_class
      assign if2_class[s*`PG_CLASS_W+:`PG_CLASS_W] = if2_bundle[s*`PG_SLOT_W+29+:`PG_CLASS_W];
    end
  endgenerate

  pg_capability #(
      .NUM_UNITS(NUM_UNITS),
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

  pg_decode #(
      .CORE_ID  (CORE_ID),
      .NUM_UNITS(NUM_UNITS),
      .DUP_EPOCH(DUP_EPOCH)
  ) u_decode (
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
      .sr_epc              (core_epc),
      .sr_cause            (core_cause),
      .sr_cycles           (perf_cycles),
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

  pg_boundary u_boundary (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .core_running          (core_running),
      .run_state             (run_state),
      .run_start             (run_start),
      .run_resume            (run_resume),
      .core_halt_req         (core_halt_req),
      .core_vbase            (core_vbase),
      .irq_valid             (irq_valid),
      .irq_source            (irq_source),
      .irq_take              (irq_take),
      .irq_take_source       (irq_take_source),
      .dbg_step              (dbg_step),
      .dbg_bp_enable         (dbg_bp_enable),
      .dbg_bp_addr           (dbg_bp_addr),
      .dbg_halt_reason       (dbg_halt_reason),
      .dbg_bp_hit            (dbg_bp_hit),
      .hold                  (hold),
      .frontend_enable       (frontend_enable),
      .id_move               (id_move),
      .if2_pc                (if2_pc),
      .id_valid              (id_valid),
      .id_pc                 (id_pc),
      .id_illegal            (id_illegal),
      .id_unrepairable       (id_unrepairable),
      .id_mark               (id_mark),
      .id_issue              (id_issue),
      .id_halt               (id_halt),
      .split                 (id_split),
      .route_first           (route_first),
      .route_wait            (route_wait),
      .route_reroute         (route_reroute),
      .taken_valid           (taken_valid),
      .reti_effect           (reti_effect),
      .boundary_block        (boundary_block),
      .id_exception          (id_exception),
      .id_fault              (id_fault),
      .id_stop               (id_stop),
      .id_interrupt          (id_interrupt),
      .vector_target         (vector_target),
      .debug_write           (debug_write),
      .debug_index           (debug_index),
      .debug_wdata           (debug_wdata[`PG_PC_W-1:0]),
      .interrupt_mask        (interrupt_mask),
      .core_exception        (core_exception),
      .core_epc              (core_epc),
      .core_cause            (core_cause),
      .perf_cycles           (perf_cycles),
      .perf_bundles          (perf_bundles),
      .perf_interlock        (perf_interlock),
      .perf_reroutes         (perf_reroutes),
      .perf_fallback         (perf_fallback),
      .perf_fallback_unmarked(perf_fallback_unmarked)
  );

  // control space of the register access
  always @* begin
    case (debug_index)
      `PG_DBG_CTRL_PC: debug_rdata = {{(32 - `PG_PC_W) {1'b0}}, dbg_pc};
      `PG_DBG_CTRL_LOOP_ON: debug_rdata = {30'd0, loop_active};
      `PG_DBG_CTRL_L0_START: debug_rdata = {{(32 - `PG_PC_W) {1'b0}}, loop_start[`PG_PC_W-1:0]};
      `PG_DBG_CTRL_L0_END: debug_rdata = {{(32 - `PG_PC_W) {1'b0}}, loop_finish[`PG_PC_W-1:0]};
      `PG_DBG_CTRL_L0_COUNT: debug_rdata = {16'd0, loop_count[15:0]};
      `PG_DBG_CTRL_L1_START:
      debug_rdata = {{(32 - `PG_PC_W) {1'b0}}, loop_start[2*`PG_PC_W-1:`PG_PC_W]};
      `PG_DBG_CTRL_L1_END:
      debug_rdata = {{(32 - `PG_PC_W) {1'b0}}, loop_finish[2*`PG_PC_W-1:`PG_PC_W]};
      `PG_DBG_CTRL_L1_COUNT: debug_rdata = {16'd0, loop_count[31:16]};
      `PG_DBG_CTRL_EPC: debug_rdata = {{(32 - `PG_PC_W) {1'b0}}, core_epc};
      `PG_DBG_CTRL_CAUSE: debug_rdata = {28'd0, core_cause};
      `PG_DBG_CTRL_IMASK: debug_rdata = {31'd0, interrupt_mask};
      `PG_DBG_CTRL_BRANCHES:
      debug_rdata = {30'd0, taken_valid[0], taken_valid[1] && !taken_valid[0]};
      default: debug_rdata = 32'd0;
    endcase
  end

endmodule
