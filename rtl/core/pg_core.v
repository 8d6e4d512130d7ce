`include "pg_defs.vh"

module pg_core #(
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
    input wire dbg_reg_valid,
    input wire dbg_reg_write,
    input wire [`PG_DBG_SPACE_W-1:0] dbg_reg_space,
    input wire [5:0] dbg_reg_index,
    input wire [31:0] dbg_reg_wdata,
    output wire dbg_reg_done,
    output wire dbg_reg_error,
    output wire [31:0] dbg_reg_rdata,
    output wire [31:0] perf_cycles,
    output wire [31:0] perf_bundles,
    output wire [31:0] perf_interlock,
    output wire [31:0] perf_hold_bank,
    output wire [31:0] perf_hold_merge,
    output wire [31:0] perf_hold_remote,
    output wire [31:0] perf_hold_ext,
    output wire [31:0] ecc_count,
    output wire [15:0] ecc_addr,
    output wire ecc_uncorrectable,
    output wire bus_error,
    output wire dtcm_ready,
    input wire [NUM_UNITS*3-1:0] fmap_op,
    input wire [NUM_UNITS*2-1:0] fmap_mux,
    input wire [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    input wire router_delay_only,
    output wire [31:0] perf_reroutes,
    output wire [31:0] perf_fallback,
    output wire [31:0] perf_fallback_unmarked,
    input wire [`PG_DUP_CTRL_W-1:0] dup_ctrl,
    input wire [`PG_DUP_CLEAR_W-1:0] dup_clear,
    output wire [`PG_DUP_STATUS_W-1:0] dup_status,
    output wire [31:0] dup_pairs,
    output wire [31:0] dup_mismatches,
    output wire [31:0] dup_record,
    output wire [NUM_UNITS*3-1:0] dup_suspect,
    output wire [NUM_UNITS*3-1:0] dup_participants,
    output wire dup_event,
    input wire selftest_start,
    output wire selftest_busy,
    output wire selftest_done,
    output wire diag_done,
    output wire [31:0] selftest_cycles,
    input wire guard_start,
    output wire guard_done,
    output wire guard_port_pass,
    output wire m_test_req_valid,
    input wire m_test_req_ready,
    output wire [`PG_BUS_AW-1:0] m_test_req_addr,
    output wire m_test_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_test_req_len,
    output wire m_test_req_last,
    output wire [`PG_BUS_DW-1:0] m_test_req_wdata,
    output wire [`PG_BUS_SW-1:0] m_test_req_wstrb,
    input wire m_test_rsp_valid,
    output wire m_test_rsp_ready,
    input wire [`PG_BUS_DW-1:0] m_test_rsp_rdata,
    input wire [2-1:0] m_test_rsp_err,
    input wire m_test_rsp_last,
    output wire m_rmt_req_valid,
    input wire m_rmt_req_ready,
    output wire [`PG_BUS_AW-1:0] m_rmt_req_addr,
    output wire m_rmt_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_rmt_req_len,
    output wire m_rmt_req_last,
    output wire [`PG_BUS_DW-1:0] m_rmt_req_wdata,
    output wire [`PG_BUS_SW-1:0] m_rmt_req_wstrb,
    input wire m_rmt_rsp_valid,
    output wire m_rmt_rsp_ready,
    input wire [`PG_BUS_DW-1:0] m_rmt_rsp_rdata,
    input wire [2-1:0] m_rmt_rsp_err,
    input wire m_rmt_rsp_last,
    input wire s_dtcm_req_valid,
    output wire s_dtcm_req_ready,
    input wire [`PG_BUS_AW-1:0] s_dtcm_req_addr,
    input wire s_dtcm_req_write,
    input wire [`PG_BUS_LEN_W-1:0] s_dtcm_req_len,
    input wire s_dtcm_req_last,
    input wire [`PG_BUS_DW-1:0] s_dtcm_req_wdata,
    input wire [`PG_BUS_SW-1:0] s_dtcm_req_wstrb,
    output wire s_dtcm_rsp_valid,
    input wire s_dtcm_rsp_ready,
    output wire [`PG_BUS_DW-1:0] s_dtcm_rsp_rdata,
    output wire [2-1:0] s_dtcm_rsp_err,
    output wire s_dtcm_rsp_last,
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

  localparam NU = NUM_UNITS;
  localparam RW = `PG_REG_IDX_W;

  // observation nets, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               NU-1:0] rf_write_enable;
  wire [            NU*RW-1:0] rf_write_addr;
  wire [            NU*32-1:0] rf_write_data;
  wire [               NU-1:0] rf_write_load;
  wire [               NU-1:0] pred_write_enable;
  wire [NU*`PG_PRED_IDX_W-1:0] pred_write_index;
  wire [               NU-1:0] pred_write_value;
  wire [               NU-1:0] acc_write_enable;
  wire [ NU*`PG_ACC_IDX_W-1:0] acc_write_index;
  wire [     NU*`PG_ACC_W-1:0] acc_write_value;
  wire                         issue_valid;
  wire [         `PG_PC_W-1:0] issue_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                         hold;
  wire [               NU-1:0] issue_unit_valid;
  wire [    NU*`PG_SLOT_W-1:0] issue_slot;
  wire [            NU*32-1:0] issue_imm;
  wire [            NU*RW-1:0] issue_read_a;
  wire [            NU*RW-1:0] issue_read_b;
  wire [               NU-1:0] issue_use_a;
  wire [               NU-1:0] issue_use_b;
  wire [          NU*2*NU-1:0] issue_forward_a;
  wire [          NU*2*NU-1:0] issue_forward_b;
  wire [               NU-1:0] issue_capture;
  wire [               NU-1:0] issue_captured;
  wire [             NU*3-1:0] issue_capture_slot;
  wire [               NU-1:0] issue_dup_valid;
  wire [             NU*3-1:0] issue_dup_primary;
  wire [    `PG_NUM_PREDS-1:0] pred_state;
  wire [               RW-1:0] ctrl_read_addr;
  wire [                 31:0] ctrl_read_data;
  wire [                 31:0] exec_dbg_rdata;
  wire [                 31:0] ctrl_dbg_rdata;

  wire [                  1:0] mem_valid;
  wire [              2*3-1:0] mem_op;
  wire [             2*32-1:0] mem_base;
  wire [             2*32-1:0] mem_offset;
  wire [             2*32-1:0] mem_store_data;
  wire [             2*RW-1:0] mem_rd;
  wire [                  1:0] load_valid;
  wire [             2*RW-1:0] load_rd;
  wire [             2*32-1:0] load_data;

  // self-test issue packet and test fields
  wire                         test_mode;
  wire [               NU-1:0] test_issue_valid;
  wire [    NU*`PG_SLOT_W-1:0] test_issue_slot;
  wire [            NU*32-1:0] test_issue_imm;
  wire [               NU-1:0] test_issue_use_a;
  wire [               NU-1:0] test_issue_use_b;
  wire [          NU*2*NU-1:0] test_issue_forward_a;
  wire [          NU*2*NU-1:0] test_issue_forward_b;
  wire [            NU*32-1:0] test_operand_a;
  wire [            NU*32-1:0] test_operand_b;
  wire                         test_acc_load;
  wire [        `PG_ACC_W-1:0] test_acc_value;
  wire [    `PG_OBSERVE_W-1:0] test_observe_select;
  wire [               NU-1:0] test_observe_valid;
  wire [    NU*`PG_MISR_W-1:0] test_observe_value;

  // the fault map that diagnosis found, also written to the repair block over the bus
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             NU*3-1:0] diag_fmap_op;
  wire [             NU*2-1:0] diag_fmap_mux;
  wire [          NU*NU*4-1:0] diag_fmap_path;
  /* verilator lint_on UNUSEDSIGNAL */

  // register access of a halted core, spaces 0 to 3 in the execution cluster
  reg                          index_inside;

  always @* begin
    case (dbg_reg_space)
      `PG_DBG_SPACE_GPR: index_inside = ({26'd0, dbg_reg_index} < NUM_REGS);
      `PG_DBG_SPACE_PRED: index_inside = (dbg_reg_index < `PG_NUM_PREDS);
      `PG_DBG_SPACE_ACC_LO, `PG_DBG_SPACE_ACC_HI: index_inside = (dbg_reg_index < `PG_NUM_ACC);
      `PG_DBG_SPACE_CTRL: index_inside = (dbg_reg_index <= `PG_DBG_CTRL_BRANCHES);
      default: index_inside = 1'b0;
    endcase
  end

  wire access_ok = dbg_reg_valid && core_halted && index_inside;
  wire access_exec = access_ok && !dbg_reg_space[2];
  wire access_ctrl_write = access_ok && dbg_reg_write && (dbg_reg_space == `PG_DBG_SPACE_CTRL);

  reg access_done_reg;
  reg access_error_reg;
  reg access_ctrl_reg;
  reg [31:0] access_ctrl_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_done_reg  <= 1'b0;
      access_error_reg <= 1'b0;
    end else begin
      access_done_reg  <= dbg_reg_valid;
      access_error_reg <= dbg_reg_valid && !access_ok;
    end
  end

  always @(posedge clk) begin
    if (dbg_reg_valid) begin
      access_ctrl_reg       <= dbg_reg_space[2];
      access_ctrl_rdata_reg <= ctrl_dbg_rdata;
    end
  end

  assign dbg_reg_done = access_done_reg;
  assign dbg_reg_error = access_error_reg;
  assign dbg_reg_rdata = access_error_reg ? 32'd0 :
                         access_ctrl_reg ? access_ctrl_rdata_reg : exec_dbg_rdata;

  // issue packet into the execution cluster
  wire [NU-1:0] exec_valid = test_mode ? test_issue_valid : issue_unit_valid;
  wire [NU*`PG_SLOT_W-1:0] exec_slot = test_mode ? test_issue_slot : issue_slot;
  wire [NU*32-1:0] exec_imm = test_mode ? test_issue_imm : issue_imm;
  wire [NU-1:0] exec_use_a = test_mode ? test_issue_use_a : issue_use_a;
  wire [NU-1:0] exec_use_b = test_mode ? test_issue_use_b : issue_use_b;
  wire [NU*2*NU-1:0] exec_forward_a = test_mode ? test_issue_forward_a : issue_forward_a;
  wire [NU*2*NU-1:0] exec_forward_b = test_mode ? test_issue_forward_b : issue_forward_b;
  wire [NU-1:0] exec_capture = issue_capture & {NU{!test_mode}};
  wire [NU-1:0] exec_captured = issue_captured & {NU{!test_mode}};
  wire [NU-1:0] exec_dup = issue_dup_valid & {NU{!test_mode}};

  // duplicated execution, off in test mode
  wire dup_enable = dup_ctrl[`PG_DUP_CTRL_ENABLE] && !test_mode;
  wire dup_halt_request;
  wire halt_request = core_halt_req || dup_halt_request;

  wire [NU*`PG_DUP_CHECK_W-1:0] check_value;
  wire [NU*`PG_DUP_MAC_CHECK_W-1:0] mac_check_value;
  wire [NU*`PG_CLASS_W-1:0] issue_class;
  wire [4:0] report_pairs;
  wire [4:0] report_mismatches;
  wire report_first_valid;
  wire [`PG_PC_W-1:0] report_first_pc;
  wire [2:0] report_first_primary;
  wire [2:0] report_first_duplicate;
  wire [`PG_DUP_OPERATOR_W-1:0] report_first_operator;
  wire [NU*3-1:0] report_suspect;
  wire [NU*3-1:0] report_participants;

  genvar lane;
  generate
    for (lane = 0; lane < NU; lane = lane + 1) begin : g_issue_class
      assign issue_class[lane*`PG_CLASS_W+:`PG_CLASS_W] = issue_slot[lane*`PG_SLOT_W+29+:`PG_CLASS_W];
    end
  endgenerate

  pg_dup_compare #(
      .NUM_UNITS(NUM_UNITS)
  ) u_dup_compare (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hold                  (hold),
      .rr_dup_valid          (exec_dup),
      .rr_dup_primary        (issue_dup_primary),
      .rr_class              (issue_class),
      .rr_pc                 (issue_pc),
      .check_value           (check_value),
      .mac_check_value       (mac_check_value),
      .report_pairs          (report_pairs),
      .report_mismatches     (report_mismatches),
      .report_first_valid    (report_first_valid),
      .report_first_pc       (report_first_pc),
      .report_first_primary  (report_first_primary),
      .report_first_duplicate(report_first_duplicate),
      .report_first_operator (report_first_operator),
      .report_suspect        (report_suspect),
      .report_participants   (report_participants)
  );

  pg_dup_report #(
      .NUM_UNITS(NUM_UNITS)
  ) u_dup_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .halt_enable           (dup_ctrl[`PG_DUP_CTRL_HALT]),
      .clear                 (dup_clear),
      .report_pairs          (report_pairs),
      .report_mismatches     (report_mismatches),
      .report_first_valid    (report_first_valid),
      .report_first_pc       (report_first_pc),
      .report_first_primary  (report_first_primary),
      .report_first_duplicate(report_first_duplicate),
      .report_first_operator (report_first_operator),
      .report_suspect        (report_suspect),
      .report_participants   (report_participants),
      .dup_status            (dup_status),
      .dup_pairs             (dup_pairs),
      .dup_mismatches        (dup_mismatches),
      .dup_record            (dup_record),
      .dup_suspect           (dup_suspect),
      .dup_participants      (dup_participants),
      .dup_event             (dup_event),
      .halt_request          (dup_halt_request)
  );

  pg_frontend #(
      .CORE_ID  (CORE_ID),
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS (NUM_REGS),
      .UNIT_OPS (UNIT_OPS),
      .DUP_EPOCH(DUP_EPOCH)
  ) u_frontend (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .core_start            (core_start),
      .core_entry            (core_entry),
      .core_vbase            (core_vbase),
      .core_halt_req         (halt_request),
      .core_task_id          (core_task_id),
      .core_running          (core_running),
      .core_halted           (core_halted),
      .core_exception        (core_exception),
      .core_epc              (core_epc),
      .core_cause            (core_cause),
      .irq_valid             (irq_valid),
      .irq_source            (irq_source),
      .irq_take              (irq_take),
      .irq_take_source       (irq_take_source),
      .dbg_resume            (dbg_resume),
      .dbg_step              (dbg_step),
      .dbg_bp_enable         (dbg_bp_enable),
      .dbg_bp_addr           (dbg_bp_addr),
      .dbg_halt_reason       (dbg_halt_reason),
      .dbg_bp_hit            (dbg_bp_hit),
      .dbg_pc                (dbg_pc),
      .debug_write           (access_ctrl_write),
      .debug_index           (dbg_reg_index),
      .debug_wdata           (dbg_reg_wdata[15:0]),
      .debug_rdata           (ctrl_dbg_rdata),
      .perf_cycles           (perf_cycles),
      .perf_bundles          (perf_bundles),
      .perf_interlock        (perf_interlock),
      .fmap_op               (fmap_op),
      .fmap_mux              (fmap_mux),
      .fmap_path             (fmap_path),
      .router_delay_only     (router_delay_only),
      .perf_reroutes         (perf_reroutes),
      .perf_fallback         (perf_fallback),
      .perf_fallback_unmarked(perf_fallback_unmarked),
      .hold                  (hold),
      .issue_valid           (issue_unit_valid),
      .issue_slot            (issue_slot),
      .issue_imm             (issue_imm),
      .issue_read_a          (issue_read_a),
      .issue_read_b          (issue_read_b),
      .issue_use_a           (issue_use_a),
      .issue_use_b           (issue_use_b),
      .issue_forward_a       (issue_forward_a),
      .issue_forward_b       (issue_forward_b),
      .issue_capture         (issue_capture),
      .issue_captured        (issue_captured),
      .issue_capture_slot    (issue_capture_slot),
      .dup_enable            (dup_enable),
      .issue_dup_valid       (issue_dup_valid),
      .issue_dup_primary     (issue_dup_primary),
      .issue_bundle_valid    (issue_valid),
      .issue_pc              (issue_pc),
      .pred_state            (pred_state),
      .ctrl_read_addr        (ctrl_read_addr),
      .ctrl_read_data        (ctrl_read_data),
      .s_ptcm_req_valid      (s_ptcm_req_valid),
      .s_ptcm_req_ready      (s_ptcm_req_ready),
      .s_ptcm_req_addr       (s_ptcm_req_addr),
      .s_ptcm_req_write      (s_ptcm_req_write),
      .s_ptcm_req_len        (s_ptcm_req_len),
      .s_ptcm_req_last       (s_ptcm_req_last),
      .s_ptcm_req_wdata      (s_ptcm_req_wdata),
      .s_ptcm_req_wstrb      (s_ptcm_req_wstrb),
      .s_ptcm_rsp_valid      (s_ptcm_rsp_valid),
      .s_ptcm_rsp_ready      (s_ptcm_rsp_ready),
      .s_ptcm_rsp_rdata      (s_ptcm_rsp_rdata),
      .s_ptcm_rsp_err        (s_ptcm_rsp_err),
      .s_ptcm_rsp_last       (s_ptcm_rsp_last)
  );

  pg_exec #(
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS (NUM_REGS),
      .UNIT_OPS (UNIT_OPS)
  ) u_exec (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (hold),
      .issue_valid        (exec_valid),
      .issue_slot         (exec_slot),
      .issue_imm          (exec_imm),
      .issue_read_a       (issue_read_a),
      .issue_read_b       (issue_read_b),
      .issue_use_a        (exec_use_a),
      .issue_use_b        (exec_use_b),
      .issue_forward_a    (exec_forward_a),
      .issue_forward_b    (exec_forward_b),
      .issue_capture      (exec_capture),
      .issue_captured     (exec_captured),
      .issue_capture_slot (issue_capture_slot),
      .issue_dup          (exec_dup),
      .check_value        (check_value),
      .mac_check_value    (mac_check_value),
      .test_mode          (test_mode),
      .test_operand_a     (test_operand_a),
      .test_operand_b     (test_operand_b),
      .test_acc_load      (test_acc_load),
      .test_acc_value     (test_acc_value),
      .test_observe_select(test_observe_select),
      .test_observe_valid (test_observe_valid),
      .test_observe_value (test_observe_value),
      .pred_state         (pred_state),
      .ctrl_read_addr     (ctrl_read_addr),
      .ctrl_read_data     (ctrl_read_data),
      .mem_valid          (mem_valid),
      .mem_op             (mem_op),
      .mem_base           (mem_base),
      .mem_offset         (mem_offset),
      .mem_store_data     (mem_store_data),
      .mem_rd             (mem_rd),
      .load_valid         (load_valid),
      .load_rd            (load_rd),
      .load_data          (load_data),
      .rf_write_enable    (rf_write_enable),
      .rf_write_addr      (rf_write_addr),
      .rf_write_data      (rf_write_data),
      .rf_write_load      (rf_write_load),
      .pred_write_enable  (pred_write_enable),
      .pred_write_index   (pred_write_index),
      .pred_write_value   (pred_write_value),
      .acc_write_enable   (acc_write_enable),
      .acc_write_index    (acc_write_index),
      .acc_write_value    (acc_write_value),
      .dbg_valid          (access_exec),
      .dbg_write          (dbg_reg_write),
      .dbg_space          (dbg_reg_space[1:0]),
      .dbg_index          (dbg_reg_index[RW-1:0]),
      .dbg_wdata          (dbg_reg_wdata),
      .dbg_rdata          (exec_dbg_rdata)
  );

  pg_selftest #(
      .CORE_ID  (CORE_ID),
      .NUM_UNITS(NUM_UNITS),
      .UNIT_OPS (UNIT_OPS)
  ) u_selftest (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (hold),
      .start              (selftest_start),
      .busy               (selftest_busy),
      .done               (selftest_done),
      .diag_done          (diag_done),
      .cycles             (selftest_cycles),
      .guard_start        (guard_start),
      .guard_done         (guard_done),
      .guard_port_pass    (guard_port_pass),
      .test_mode          (test_mode),
      .issue_valid        (test_issue_valid),
      .issue_slot         (test_issue_slot),
      .issue_imm          (test_issue_imm),
      .issue_use_a        (test_issue_use_a),
      .issue_use_b        (test_issue_use_b),
      .issue_forward_a    (test_issue_forward_a),
      .issue_forward_b    (test_issue_forward_b),
      .test_operand_a     (test_operand_a),
      .test_operand_b     (test_operand_b),
      .test_acc_load      (test_acc_load),
      .test_acc_value     (test_acc_value),
      .test_observe_select(test_observe_select),
      .test_observe_valid (test_observe_valid),
      .test_observe_value (test_observe_value),
      .fmap_op            (diag_fmap_op),
      .fmap_mux           (diag_fmap_mux),
      .fmap_path          (diag_fmap_path),
      .m_test_req_valid   (m_test_req_valid),
      .m_test_req_ready   (m_test_req_ready),
      .m_test_req_addr    (m_test_req_addr),
      .m_test_req_write   (m_test_req_write),
      .m_test_req_len     (m_test_req_len),
      .m_test_req_last    (m_test_req_last),
      .m_test_req_wdata   (m_test_req_wdata),
      .m_test_req_wstrb   (m_test_req_wstrb),
      .m_test_rsp_valid   (m_test_rsp_valid),
      .m_test_rsp_ready   (m_test_rsp_ready),
      .m_test_rsp_rdata   (m_test_rsp_rdata),
      .m_test_rsp_err     (m_test_rsp_err),
      .m_test_rsp_last    (m_test_rsp_last)
  );

  pg_lsu #(
      .CORE_ID(CORE_ID)
  ) u_lsu (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold             (hold),
      .mem_valid        (mem_valid),
      .mem_op           (mem_op),
      .mem_base         (mem_base),
      .mem_offset       (mem_offset),
      .mem_store_data   (mem_store_data),
      .mem_rd           (mem_rd),
      .load_valid       (load_valid),
      .load_rd          (load_rd),
      .load_data        (load_data),
      .perf_hold_bank   (perf_hold_bank),
      .perf_hold_merge  (perf_hold_merge),
      .perf_hold_remote (perf_hold_remote),
      .perf_hold_ext    (perf_hold_ext),
      .ecc_count        (ecc_count),
      .ecc_addr         (ecc_addr),
      .ecc_uncorrectable(ecc_uncorrectable),
      .bus_error        (bus_error),
      .dtcm_ready       (dtcm_ready),
      .m_rmt_req_valid  (m_rmt_req_valid),
      .m_rmt_req_ready  (m_rmt_req_ready),
      .m_rmt_req_addr   (m_rmt_req_addr),
      .m_rmt_req_write  (m_rmt_req_write),
      .m_rmt_req_len    (m_rmt_req_len),
      .m_rmt_req_last   (m_rmt_req_last),
      .m_rmt_req_wdata  (m_rmt_req_wdata),
      .m_rmt_req_wstrb  (m_rmt_req_wstrb),
      .m_rmt_rsp_valid  (m_rmt_rsp_valid),
      .m_rmt_rsp_ready  (m_rmt_rsp_ready),
      .m_rmt_rsp_rdata  (m_rmt_rsp_rdata),
      .m_rmt_rsp_err    (m_rmt_rsp_err),
      .m_rmt_rsp_last   (m_rmt_rsp_last),
      .s_dtcm_req_valid (s_dtcm_req_valid),
      .s_dtcm_req_ready (s_dtcm_req_ready),
      .s_dtcm_req_addr  (s_dtcm_req_addr),
      .s_dtcm_req_write (s_dtcm_req_write),
      .s_dtcm_req_len   (s_dtcm_req_len),
      .s_dtcm_req_last  (s_dtcm_req_last),
      .s_dtcm_req_wdata (s_dtcm_req_wdata),
      .s_dtcm_req_wstrb (s_dtcm_req_wstrb),
      .s_dtcm_rsp_valid (s_dtcm_rsp_valid),
      .s_dtcm_rsp_ready (s_dtcm_rsp_ready),
      .s_dtcm_rsp_rdata (s_dtcm_rsp_rdata),
      .s_dtcm_rsp_err   (s_dtcm_rsp_err),
      .s_dtcm_rsp_last  (s_dtcm_rsp_last)
  );

endmodule
