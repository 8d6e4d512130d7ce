`include "pg_defs.vh"

module pg_decode #(
    parameter CORE_ID   = 0,
    parameter NUM_UNITS = 6
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                hold,
    input  wire                                external_busy,
    input  wire                                running,
    input  wire [                         2:0] core_task_id,
    input  wire                                if2_valid,
    input  wire [                `PG_PC_W-1:0] if2_pc,
    input  wire [    NUM_UNITS*`PG_SLOT_W-1:0] if2_bundle,
    input  wire [               NUM_UNITS-1:0] pre_execute,
    input  wire [               NUM_UNITS-1:0] pre_mfsr,
    input  wire [               NUM_UNITS-1:0] pre_predicated,
    input  wire [               NUM_UNITS-1:0] pre_dest_valid,
    input  wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] pre_dest_index,
    input  wire [               NUM_UNITS-1:0] pre_dest_load,
    input  wire [               NUM_UNITS-1:0] pre_dest_multiply,
    input  wire [               NUM_UNITS-1:0] pre_read_a_valid,
    input  wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] pre_read_a_index,
    input  wire [               NUM_UNITS-1:0] pre_read_b_valid,
    input  wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] pre_read_b_index,
    input  wire [               NUM_UNITS-1:0] pre_pred_write_valid,
    input  wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] pre_pred_write_index,
    input  wire [            NUM_UNITS*32-1:0] pre_immediate,
    input  wire                                pre_illegal,
    input  wire                                pre_ctrl_valid,
    input  wire [                         2:0] pre_ctrl_op,
    input  wire [                `PG_PC_W-1:0] pre_branch_target,
    input  wire [                `PG_PC_W-1:0] pre_return_address,
    input  wire [                `PG_PC_W-1:0] pre_loop_end,
    input  wire                                pre_loop_level,
    input  wire [                        15:0] pre_loop_count,
    input  wire                                flush,
    input  wire                                stop_request,
    output wire                                id_move,
    output wire                                id_issue,
    output wire                                id_exception,
    output wire                                id_stop,
    output wire [                `PG_PC_W-1:0] id_pc,
    output wire                                id_branch,
    output wire [                `PG_PC_W-1:0] id_branch_target,
    output wire                                id_setup,
    output wire                                id_setup_level,
    output wire [                        15:0] id_setup_count,
    output wire [                `PG_PC_W-1:0] id_setup_start,
    output wire [                `PG_PC_W-1:0] id_setup_end,
    output wire                                id_halt,
    output wire                                pipeline_empty,
    input  wire [           `PG_NUM_PREDS-1:0] pred_state,
    output wire [           `PG_REG_IDX_W-1:0] ctrl_read_addr,
    // jr and loopr use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        31:0] ctrl_read_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [               NUM_UNITS-1:0] issue_valid,
    output wire [    NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    output wire [            NUM_UNITS*32-1:0] issue_imm,
    output wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    output wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    output wire [               NUM_UNITS-1:0] issue_use_a,
    output wire [               NUM_UNITS-1:0] issue_use_b,
    output wire [   NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    output wire [   NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    output wire                                issue_bundle_valid,
    output wire [                `PG_PC_W-1:0] issue_pc,
    output wire                                core_exception,
    output wire [                `PG_PC_W-1:0] core_epc,
    output wire [                         3:0] core_cause,
    output wire [                        31:0] perf_cycles,
    output wire [                        31:0] perf_bundles,
    output wire [                        31:0] perf_interlock
);

  localparam NU = NUM_UNITS;
  localparam BUNDLE_W = NU * `PG_SLOT_W;
  localparam RW = `PG_REG_IDX_W;
  localparam PW = `PG_PRED_IDX_W;
  localparam FW = 2 * NU;

  // ID stage registers
  reg                id_valid_reg;
  reg [`PG_PC_W-1:0] id_pc_reg;
  reg [BUNDLE_W-1:0] id_slot_reg;
  reg [      NU-1:0] id_execute_reg;
  reg [      NU-1:0] id_mfsr_reg;
  reg [      NU-1:0] id_predicated_reg;
  reg [      NU-1:0] id_dest_valid_reg;
  reg [   NU*RW-1:0] id_dest_index_reg;
  reg [      NU-1:0] id_dest_load_reg;
  reg [      NU-1:0] id_dest_multiply_reg;
  reg [      NU-1:0] id_read_a_valid_reg;
  reg [   NU*RW-1:0] id_read_a_index_reg;
  reg [      NU-1:0] id_read_b_valid_reg;
  reg [   NU*RW-1:0] id_read_b_index_reg;
  reg [      NU-1:0] id_pred_write_valid_reg;
  reg [   NU*PW-1:0] id_pred_write_index_reg;
  reg [   NU*32-1:0] id_immediate_reg;
  reg                id_illegal_reg;
  reg                id_ctrl_valid_reg;
  reg [         2:0] id_ctrl_op_reg;
  reg [`PG_PC_W-1:0] id_branch_target_reg;
  reg [`PG_PC_W-1:0] id_return_reg;
  reg [`PG_PC_W-1:0] id_loop_end_reg;
  reg                id_loop_level_reg;
  reg [        15:0] id_loop_count_reg;

  // issue packet, the RR stage
  reg [      NU-1:0] issue_valid_reg;
  reg [BUNDLE_W-1:0] issue_slot_reg;
  reg [   NU*32-1:0] issue_imm_reg;
  reg [   NU*RW-1:0] issue_read_a_reg;
  reg [   NU*RW-1:0] issue_read_b_reg;
  reg [      NU-1:0] issue_use_a_reg;
  reg [      NU-1:0] issue_use_b_reg;
  reg [   NU*FW-1:0] issue_forward_a_reg;
  reg [   NU*FW-1:0] issue_forward_b_reg;
  reg                issue_bundle_valid_reg;
  reg [`PG_PC_W-1:0] issue_pc_reg;

  // destination tags of the RR, EX1, EX2 and EX3 stages
  reg [      NU-1:0] rr_write_reg;
  reg [      NU-1:0] rr_load_reg;
  reg [      NU-1:0] rr_multiply_reg;
  reg [      NU-1:0] rr_predicated_reg;
  reg [   NU*RW-1:0] rr_index_reg;
  reg [      NU-1:0] rr_pred_write_reg;
  reg [   NU*PW-1:0] rr_pred_index_reg;
  reg [      NU-1:0] ex1_valid_reg;
  reg [      NU-1:0] ex1_write_reg;
  reg [      NU-1:0] ex1_load_reg;
  reg [      NU-1:0] ex1_predicated_reg;
  reg [   NU*RW-1:0] ex1_index_reg;
  reg [      NU-1:0] ex1_pred_write_reg;
  reg [   NU*PW-1:0] ex1_pred_index_reg;
  reg [      NU-1:0] ex2_valid_reg;
  reg [      NU-1:0] ex2_write_reg;
  reg [      NU-1:0] ex2_load_reg;
  reg [   NU*RW-1:0] ex2_index_reg;
  reg [      NU-1:0] ex3_valid_reg;
  reg [      NU-1:0] ex3_write_reg;
  reg [   NU*RW-1:0] ex3_index_reg;

  reg [`PG_PC_W-1:0] epc_reg;
  reg [         3:0] cause_reg;
  reg                exception_reg;
  reg [        31:0] cycles_reg;
  reg [        31:0] bundles_reg;
  reg [        31:0] interlock_reg;

  // ID register load
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      id_valid_reg <= 1'b0;
    end else if (id_move) begin
      id_valid_reg <= if2_valid;
    end
  end

  always @(posedge clk) begin
    if (id_move) begin
      id_pc_reg               <= if2_pc;
      id_slot_reg             <= if2_bundle;
      id_execute_reg          <= pre_execute;
      id_mfsr_reg             <= pre_mfsr;
      id_predicated_reg       <= pre_predicated;
      id_dest_valid_reg       <= pre_dest_valid;
      id_dest_index_reg       <= pre_dest_index;
      id_dest_load_reg        <= pre_dest_load;
      id_dest_multiply_reg    <= pre_dest_multiply;
      id_read_a_valid_reg     <= pre_read_a_valid;
      id_read_a_index_reg     <= pre_read_a_index;
      id_read_b_valid_reg     <= pre_read_b_valid;
      id_read_b_index_reg     <= pre_read_b_index;
      id_pred_write_valid_reg <= pre_pred_write_valid;
      id_pred_write_index_reg <= pre_pred_write_index;
      id_immediate_reg        <= pre_immediate;
      id_illegal_reg          <= pre_illegal;
      id_ctrl_valid_reg       <= pre_ctrl_valid;
      id_ctrl_op_reg          <= pre_ctrl_op;
      id_branch_target_reg    <= pre_branch_target;
      id_return_reg           <= pre_return_address;
      id_loop_end_reg         <= pre_loop_end;
      id_loop_level_reg       <= pre_loop_level;
      id_loop_count_reg       <= pre_loop_count;
    end
  end

  // control operation in slot 0
  wire    [PW-1:0] ctrl_pred = id_slot_reg[`PG_F_PRED];
  wire             ctrl_sense = id_slot_reg[`PG_F_PSENSE];
  wire    [RW-1:0] ctrl_ra = id_slot_reg[`PG_F_RA];
  wire             ctrl_jump = id_ctrl_valid_reg && (id_ctrl_op_reg == `PG_CTRL_JR);
  wire             ctrl_loopr = id_ctrl_valid_reg && (id_ctrl_op_reg == `PG_CTRL_LOOPR);
  wire             ctrl_call = id_ctrl_valid_reg && (id_ctrl_op_reg == `PG_CTRL_CALL);

  reg              pred_busy;
  reg              register_busy;
  integer          p;

  always @* begin
    pred_busy = 1'b0;
    register_busy = 1'b0;
    for (p = 0; p < NU; p = p + 1) begin
      if (rr_pred_write_reg[p] && (rr_pred_index_reg[p*PW+:PW] == ctrl_pred)) begin
        pred_busy = 1'b1;
      end
      if (ex1_pred_write_reg[p] && (ex1_pred_index_reg[p*PW+:PW] == ctrl_pred)) begin
        pred_busy = 1'b1;
      end
      if ((rr_write_reg[p] && (rr_index_reg[p*RW+:RW] == ctrl_ra)) ||
          (ex1_write_reg[p] && (ex1_index_reg[p*RW+:RW] == ctrl_ra)) ||
          (ex2_write_reg[p] && (ex2_index_reg[p*RW+:RW] == ctrl_ra)) ||
          (ex3_write_reg[p] && (ex3_index_reg[p*RW+:RW] == ctrl_ra))) begin
        register_busy = 1'b1;
      end
    end
    if (ctrl_pred == {PW{1'b0}}) begin
      pred_busy = 1'b0;
    end
  end

  wire register_wait = (ctrl_jump || ctrl_loopr) && register_busy;
  wire ctrl_stall = id_ctrl_valid_reg && (pred_busy || register_wait);
  wire ctrl_taken = id_ctrl_valid_reg && (pred_state[ctrl_pred] ^ ctrl_sense);

  assign ctrl_read_addr = ctrl_ra;

  // operand hazards per slot
  wire [NU*FW-1:0] slot_forward_a;
  wire [NU*FW-1:0] slot_forward_b;
  wire [   NU-1:0] slot_stall_a;
  wire [   NU-1:0] slot_stall_b;

  genvar s;
  generate
    for (s = 0; s < NU; s = s + 1) begin : g_hazard
      pg_operand_hazard #(
          .NUM_UNITS(NU)
      ) u_hazard_a (
          .read_valid    (id_read_a_valid_reg[s]),
          .read_index    (id_read_a_index_reg[s*RW+:RW]),
          .rr_write      (rr_write_reg),
          .rr_load       (rr_load_reg),
          .rr_multiply   (rr_multiply_reg),
          .rr_predicated (rr_predicated_reg),
          .rr_index      (rr_index_reg),
          .ex1_write     (ex1_write_reg),
          .ex1_load      (ex1_load_reg),
          .ex1_predicated(ex1_predicated_reg),
          .ex1_index     (ex1_index_reg),
          .ex2_write     (ex2_write_reg),
          .ex2_load      (ex2_load_reg),
          .ex2_index     (ex2_index_reg),
          .forward       (slot_forward_a[s*FW+:FW]),
          .stall         (slot_stall_a[s])
      );

      pg_operand_hazard #(
          .NUM_UNITS(NU)
      ) u_hazard_b (
          .read_valid    (id_read_b_valid_reg[s]),
          .read_index    (id_read_b_index_reg[s*RW+:RW]),
          .rr_write      (rr_write_reg),
          .rr_load       (rr_load_reg),
          .rr_multiply   (rr_multiply_reg),
          .rr_predicated (rr_predicated_reg),
          .rr_index      (rr_index_reg),
          .ex1_write     (ex1_write_reg),
          .ex1_load      (ex1_load_reg),
          .ex1_predicated(ex1_predicated_reg),
          .ex1_index     (ex1_index_reg),
          .ex2_write     (ex2_write_reg),
          .ex2_load      (ex2_load_reg),
          .ex2_index     (ex2_index_reg),
          .forward       (slot_forward_b[s*FW+:FW]),
          .stall         (slot_stall_b[s])
      );
    end
  endgenerate

  // special registers and the call link, both issued as movi
  reg     [NU*32-1:0] slot_immediate;
  reg     [   NU-1:0] slot_rewrite;
  integer             k;

  always @* begin
    slot_immediate = id_immediate_reg;
    for (k = 0; k < NU; k = k + 1) begin
      slot_rewrite[k] = id_mfsr_reg[k] || ((k == 0) && ctrl_call);
      if (id_mfsr_reg[k]) begin
        case (id_slot_reg[k*`PG_SLOT_W+10+:RW])
          `PG_SR_CORE_ID: slot_immediate[k*32+:32] = CORE_ID;
          `PG_SR_TASK_ID: slot_immediate[k*32+:32] = {29'd0, core_task_id};
          `PG_SR_EPC: slot_immediate[k*32+:32] = {{(32 - `PG_PC_W) {1'b0}}, epc_reg};
          `PG_SR_CAUSE: slot_immediate[k*32+:32] = {28'd0, cause_reg};
          `PG_SR_CYCLE: slot_immediate[k*32+:32] = cycles_reg;
          default: slot_immediate[k*32+:32] = 32'd0;
        endcase
      end
    end
  end

  // steering, slot of each unit as a one-hot select
  wire [NU*NU-1:0] unit_select;

  genvar u;
  genvar t;
  generate
    for (u = 0; u < NU; u = u + 1) begin : g_select
      for (t = 0; t < NU; t = t + 1) begin : g_slot
        assign unit_select[u*NU+t] = (u == t);
      end
    end
  endgenerate

  reg     [        NU-1:0] unit_execute;
  reg     [  BUNDLE_W-1:0] unit_slot;
  reg     [     NU*32-1:0] unit_immediate;
  reg     [     NU*RW-1:0] unit_read_a;
  reg     [     NU*RW-1:0] unit_read_b;
  reg     [        NU-1:0] unit_use_a;
  reg     [        NU-1:0] unit_use_b;
  reg     [     NU*FW-1:0] unit_forward_a;
  reg     [     NU*FW-1:0] unit_forward_b;
  reg     [        NU-1:0] unit_stall;
  reg     [        NU-1:0] unit_write;
  reg     [        NU-1:0] unit_load;
  reg     [        NU-1:0] unit_multiply;
  reg     [        NU-1:0] unit_predicated;
  reg     [     NU*RW-1:0] unit_index;
  reg     [        NU-1:0] unit_pred_write;
  reg     [     NU*PW-1:0] unit_pred_index;
  reg     [`PG_SLOT_W-1:0] rewritten;
  integer                  x;
  integer                  y;

  always @* begin
    unit_execute = {NU{1'b0}};
    unit_slot = {BUNDLE_W{1'b0}};
    unit_immediate = {NU * 32{1'b0}};
    unit_read_a = {NU * RW{1'b0}};
    unit_read_b = {NU * RW{1'b0}};
    unit_use_a = {NU{1'b0}};
    unit_use_b = {NU{1'b0}};
    unit_forward_a = {NU * FW{1'b0}};
    unit_forward_b = {NU * FW{1'b0}};
    unit_stall = {NU{1'b0}};
    unit_write = {NU{1'b0}};
    unit_load = {NU{1'b0}};
    unit_multiply = {NU{1'b0}};
    unit_predicated = {NU{1'b0}};
    unit_index = {NU * RW{1'b0}};
    unit_pred_write = {NU{1'b0}};
    unit_pred_index = {NU * PW{1'b0}};
    rewritten = {`PG_SLOT_W{1'b0}};
    for (x = 0; x < NU; x = x + 1) begin
      for (y = 0; y < NU; y = y + 1) begin
        if (unit_select[x*NU+y]) begin
          rewritten = id_slot_reg[y*`PG_SLOT_W+:`PG_SLOT_W];
          if (slot_rewrite[y]) begin
            rewritten = {`PG_CLASS_ALU, `PG_ALU_MOVI, rewritten[25:16], 16'd0};
          end
          unit_execute[x] = unit_execute[x] | id_execute_reg[y];
          unit_slot[x*`PG_SLOT_W+:`PG_SLOT_W] = unit_slot[x*`PG_SLOT_W+:`PG_SLOT_W] | rewritten;
          unit_immediate[x*32+:32] = unit_immediate[x*32+:32] | slot_immediate[y*32+:32];
          unit_read_a[x*RW+:RW] = unit_read_a[x*RW+:RW] | id_read_a_index_reg[y*RW+:RW];
          unit_read_b[x*RW+:RW] = unit_read_b[x*RW+:RW] | id_read_b_index_reg[y*RW+:RW];
          unit_use_a[x] = unit_use_a[x] | id_read_a_valid_reg[y];
          unit_use_b[x] = unit_use_b[x] | id_read_b_valid_reg[y];
          unit_forward_a[x*FW+:FW] = unit_forward_a[x*FW+:FW] | slot_forward_a[y*FW+:FW];
          unit_forward_b[x*FW+:FW] = unit_forward_b[x*FW+:FW] | slot_forward_b[y*FW+:FW];
          unit_write[x] = unit_write[x] | id_dest_valid_reg[y];
          unit_load[x] = unit_load[x] | id_dest_load_reg[y];
          unit_multiply[x] = unit_multiply[x] | id_dest_multiply_reg[y];
          unit_predicated[x] = unit_predicated[x] | id_predicated_reg[y];
          unit_index[x*RW+:RW] = unit_index[x*RW+:RW] | id_dest_index_reg[y*RW+:RW];
          unit_pred_write[x] = unit_pred_write[x] | id_pred_write_valid_reg[y];
          unit_pred_index[x*PW+:PW] = unit_pred_index[x*PW+:PW] | id_pred_write_index_reg[y*PW+:PW];
        end
      end
    end

    // a unit that issued a load cannot write its port in the next issue cycle
    for (x = 0; x < NU; x = x + 1) begin
      unit_stall[x] = rr_load_reg[x] && unit_write[x] && !unit_load[x];
    end
  end

  wire id_stall = (|slot_stall_a) || (|slot_stall_b) || (|unit_stall) || ctrl_stall;

  // stage progress
  wire frontend_enable = !hold && !external_busy;
  wire id_go = frontend_enable && !stop_request;

  assign id_issue = id_go && id_valid_reg && !id_illegal_reg && !id_stall;
  assign id_exception = id_go && id_valid_reg && id_illegal_reg;
  assign id_move = id_go && (!id_valid_reg || (!id_illegal_reg && !id_stall));
  assign id_stop = frontend_enable && stop_request;
  assign id_pc = id_pc_reg;

  // control outcome
  assign id_branch = ctrl_taken && ((id_ctrl_op_reg == `PG_CTRL_BR) ||
                                    (id_ctrl_op_reg == `PG_CTRL_CALL) ||
                                    (id_ctrl_op_reg == `PG_CTRL_JR) ||
                                    (id_ctrl_op_reg == `PG_CTRL_RETI));
  assign id_branch_target = (id_ctrl_op_reg == `PG_CTRL_JR) ? ctrl_read_data[`PG_PC_W-1:0] :
                            (id_ctrl_op_reg == `PG_CTRL_RETI) ? epc_reg : id_branch_target_reg;
  assign id_setup = ctrl_taken && ((id_ctrl_op_reg == `PG_CTRL_LOOP) || ctrl_loopr);
  assign id_setup_level = id_loop_level_reg;
  assign id_setup_count = ctrl_loopr ? ctrl_read_data[15:0] : id_loop_count_reg;
  assign id_setup_start = id_return_reg;
  assign id_setup_end = id_loop_end_reg;
  assign id_halt = ctrl_taken && (id_ctrl_op_reg == `PG_CTRL_HALT);

  // issue packet
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= {NU{1'b0}};
    end else if (!hold) begin
      issue_valid_reg <= id_issue ? unit_execute : {NU{1'b0}};
    end
  end

  // bundle entry is reported once, in its first RR cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_bundle_valid_reg <= 1'b0;
    end else begin
      issue_bundle_valid_reg <= id_issue;
    end
  end

  always @(posedge clk) begin
    if (id_issue) begin
      issue_slot_reg      <= unit_slot;
      issue_imm_reg       <= unit_immediate;
      issue_read_a_reg    <= unit_read_a;
      issue_read_b_reg    <= unit_read_b;
      issue_use_a_reg     <= unit_use_a;
      issue_use_b_reg     <= unit_use_b;
      issue_forward_a_reg <= unit_forward_a;
      issue_forward_b_reg <= unit_forward_b;
      issue_pc_reg        <= id_pc_reg;
    end
  end

  assign issue_valid        = issue_valid_reg;
  assign issue_slot         = issue_slot_reg;
  assign issue_imm          = issue_imm_reg;
  assign issue_read_a       = issue_read_a_reg;
  assign issue_read_b       = issue_read_b_reg;
  assign issue_use_a        = issue_use_a_reg;
  assign issue_use_b        = issue_use_b_reg;
  assign issue_forward_a    = issue_forward_a_reg;
  assign issue_forward_b    = issue_forward_b_reg;
  assign issue_bundle_valid = issue_bundle_valid_reg;
  assign issue_pc           = issue_pc_reg;

  // in-flight destinations
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_write_reg       <= {NU{1'b0}};
      rr_pred_write_reg  <= {NU{1'b0}};
      ex1_valid_reg      <= {NU{1'b0}};
      ex1_write_reg      <= {NU{1'b0}};
      ex1_pred_write_reg <= {NU{1'b0}};
      ex2_valid_reg      <= {NU{1'b0}};
      ex2_write_reg      <= {NU{1'b0}};
      ex3_valid_reg      <= {NU{1'b0}};
      ex3_write_reg      <= {NU{1'b0}};
    end else if (!hold) begin
      rr_write_reg       <= id_issue ? unit_write : {NU{1'b0}};
      rr_pred_write_reg  <= id_issue ? unit_pred_write : {NU{1'b0}};
      ex1_valid_reg      <= issue_valid_reg;
      ex1_write_reg      <= rr_write_reg;
      ex1_pred_write_reg <= rr_pred_write_reg;
      ex2_valid_reg      <= ex1_valid_reg;
      ex2_write_reg      <= ex1_write_reg;
      ex3_valid_reg      <= ex2_valid_reg;
      ex3_write_reg      <= ex2_write_reg & ex2_load_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_load_reg  <= {NU{1'b0}};
      ex1_load_reg <= {NU{1'b0}};
      ex2_load_reg <= {NU{1'b0}};
    end else if (!hold) begin
      rr_load_reg  <= id_issue ? unit_load : {NU{1'b0}};
      ex1_load_reg <= rr_load_reg;
      ex2_load_reg <= ex1_load_reg;
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      rr_multiply_reg    <= unit_multiply;
      rr_predicated_reg  <= unit_predicated;
      rr_index_reg       <= unit_index;
      rr_pred_index_reg  <= unit_pred_index;
      ex1_predicated_reg <= rr_predicated_reg;
      ex1_index_reg      <= rr_index_reg;
      ex1_pred_index_reg <= rr_pred_index_reg;
      ex2_index_reg      <= ex1_index_reg;
      ex3_index_reg      <= ex2_index_reg;
    end
  end

  assign pipeline_empty = !(|{issue_valid_reg, ex1_valid_reg, ex2_valid_reg, ex3_valid_reg});

  // exception state
  always @(posedge clk) begin
    if (!rst_n) begin
      epc_reg       <= {`PG_PC_W{1'b0}};
      cause_reg     <= `PG_CAUSE_NONE;
      exception_reg <= 1'b0;
    end else begin
      exception_reg <= id_exception;
      if (id_exception) begin
        epc_reg   <= id_pc_reg;
        cause_reg <= `PG_CAUSE_ILLEGAL;
      end
    end
  end

  assign core_exception = exception_reg;
  assign core_epc = epc_reg;
  assign core_cause = cause_reg;

  // performance counters
  wire waiting = id_valid_reg && !hold && !id_issue && !id_exception && !id_stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_reg    <= 32'd0;
      bundles_reg   <= 32'd0;
      interlock_reg <= 32'd0;
    end else begin
      if (running) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
      if (id_issue) begin
        bundles_reg <= bundles_reg + 1'b1;
      end
      if (waiting) begin
        interlock_reg <= interlock_reg + 1'b1;
      end
    end
  end

  assign perf_cycles = cycles_reg;
  assign perf_bundles = bundles_reg;
  assign perf_interlock = interlock_reg;

endmodule
