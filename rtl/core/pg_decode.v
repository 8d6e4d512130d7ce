`include "pg_defs.vh"

module pg_decode #(
    parameter CORE_ID   = 0,
    parameter NUM_UNITS = 6,
    parameter DUP_EPOCH = `PG_DUP_EPOCH
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                hold,
    input  wire                                external_busy,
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
    input  wire [     NUM_UNITS*NUM_UNITS-1:0] pre_capable,
    input  wire                                pre_unrepairable,
    input  wire                                if2_mark,
    input  wire [   4*NUM_UNITS*NUM_UNITS-1:0] fmap_path,
    input  wire                                router_delay_only,
    input  wire                                flush,
    input  wire                                boundary_block,
    output wire                                frontend_enable,
    output wire                                id_move,
    output wire                                id_issue,
    output wire                                id_valid,
    output wire                                id_illegal,
    output wire                                id_unrepairable,
    output wire                                id_mark,
    output wire                                id_split,
    output wire                                route_first,
    output wire                                route_wait,
    output wire                                route_reroute,
    output wire [                `PG_PC_W-1:0] id_pc,
    output wire                                id_branch,
    output wire [                `PG_PC_W-1:0] id_branch_target,
    output wire                                id_setup,
    output wire                                id_setup_level,
    output wire [                        15:0] id_setup_count,
    output wire [                `PG_PC_W-1:0] id_setup_start,
    output wire [                `PG_PC_W-1:0] id_setup_end,
    output wire                                id_halt,
    output wire                                id_reti,
    output wire                                pipeline_empty,
    input  wire [                `PG_PC_W-1:0] sr_epc,
    input  wire [                         3:0] sr_cause,
    input  wire [                        31:0] sr_cycles,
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
    output wire [               NUM_UNITS-1:0] issue_capture,
    output wire [               NUM_UNITS-1:0] issue_captured,
    output wire [             NUM_UNITS*3-1:0] issue_capture_slot,
    input  wire                                dup_enable,
    output wire [               NUM_UNITS-1:0] issue_dup_valid,
    output wire [             NUM_UNITS*3-1:0] issue_dup_primary,
    output wire                                issue_bundle_valid,
    output wire [                `PG_PC_W-1:0] issue_pc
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
  reg [   NU*NU-1:0] id_capable_reg;
  reg                id_unrepairable_reg;
  reg                id_mark_reg;

  // issue packet, the RR stage
  reg [      NU-1:0] issue_valid_reg;
  reg [BUNDLE_W-1:0] issue_slot_reg;
  reg [   NU*32-1:0] issue_imm_reg;
  reg [   NU*RW-1:0] issue_read_a_reg;
  reg [   NU*RW-1:0] issue_read_b_reg;
  reg [      NU-1:0] issue_use_a_reg;
  reg [      NU-1:0] issue_use_b_reg;
  reg [      NU-1:0] issue_capture_reg;
  reg [      NU-1:0] issue_captured_reg;
  reg [    NU*3-1:0] issue_capture_slot_reg;
  reg [   NU*FW-1:0] issue_forward_a_reg;
  reg [   NU*FW-1:0] issue_forward_b_reg;
  reg                issue_bundle_valid_reg;
  reg [      NU-1:0] issue_dup_valid_reg;
  reg [    NU*3-1:0] issue_dup_primary_reg;
  reg [`PG_PC_W-1:0] issue_pc_reg;

  // control outcome kept over the issue cycles of a split bundle
  reg                kept_branch_reg;
  reg [`PG_PC_W-1:0] kept_target_reg;
  reg                kept_setup_reg;
  reg [        15:0] kept_count_reg;
  reg                kept_halt_reg;
  reg                kept_reti_reg;
  reg [        31:0] kept_cycles_reg;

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
      id_capable_reg          <= pre_capable;
      id_unrepairable_reg     <= pre_unrepairable;
      id_mark_reg             <= if2_mark;
    end
  end

  // control operation in slot 0
  wire [   PW-1:0] ctrl_pred = id_slot_reg[`PG_F_PRED];
  wire             ctrl_sense = id_slot_reg[`PG_F_PSENSE];
  wire [   RW-1:0] ctrl_ra = id_slot_reg[`PG_F_RA];
  wire             ctrl_jump = id_ctrl_valid_reg && (id_ctrl_op_reg == `PG_CTRL_JR);
  wire             ctrl_loopr = id_ctrl_valid_reg && (id_ctrl_op_reg == `PG_CTRL_LOOPR);

  // in-flight destinations and operand hazards
  wire [NU*FW-1:0] slot_forward_a;
  wire [NU*FW-1:0] slot_forward_b;
  wire [   NU-1:0] slot_stall_a;
  wire [   NU-1:0] slot_stall_b;
  wire [   NU-1:0] rr_load;
  wire             pred_busy;
  wire             register_busy;

  wire             register_wait = (ctrl_jump || ctrl_loopr) && register_busy;
  wire             ctrl_stall = id_ctrl_valid_reg && (pred_busy || register_wait);
  wire             ctrl_taken = id_ctrl_valid_reg && (pred_state[ctrl_pred] ^ ctrl_sense);

  assign ctrl_read_addr = ctrl_ra;

  // special registers issued as movi; the call link keeps its class, because it passes no operator.
  // A delayed MFSR of CYCLE takes the count kept at the first issue cycle. The other special
  // registers cannot change between the issue cycles of one bundle.
  wire                split;
  wire    [     31:0] bundle_cycles = split ? kept_cycles_reg : sr_cycles;
  reg     [NU*32-1:0] slot_immediate;
  reg     [   NU-1:0] slot_rewrite;
  integer             k;

  always @* begin
    slot_immediate = id_immediate_reg;
    for (k = 0; k < NU; k = k + 1) begin
      slot_rewrite[k] = id_mfsr_reg[k];
      if (id_mfsr_reg[k]) begin
        case (id_slot_reg[k*`PG_SLOT_W+10+:RW])
          `PG_SR_CORE_ID: slot_immediate[k*32+:32] = CORE_ID;
          `PG_SR_TASK_ID: slot_immediate[k*32+:32] = {29'd0, core_task_id};
          `PG_SR_EPC: slot_immediate[k*32+:32] = {{(32 - `PG_PC_W) {1'b0}}, sr_epc};
          `PG_SR_CAUSE: slot_immediate[k*32+:32] = {28'd0, sr_cause};
          `PG_SR_CYCLE: slot_immediate[k*32+:32] = bundle_cycles;
          default: slot_immediate[k*32+:32] = 32'd0;
        endcase
      end
    end
  end

  // operation classes seen by the router
  reg     [        NU-1:0] slot_idle;
  reg     [        NU-1:0] slot_store;
  reg     [        NU-1:0] slot_acc_read;
  reg     [      NU*2-1:0] slot_acc_read_index;
  reg     [        NU-1:0] slot_acc_write;
  reg     [      NU*2-1:0] slot_acc_write_index;
  reg     [        NU-1:0] own_port_stall;
  // only class, op and accumulator fields are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [`PG_SLOT_W-1:0] slot_word;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                  c;

  always @* begin
    for (c = 0; c < NU; c = c + 1) begin
      slot_word = id_slot_reg[c*`PG_SLOT_W+:`PG_SLOT_W];
      slot_idle[c] = (slot_word[`PG_F_CLASS] == `PG_CLASS_NOP) ||
                     ((c == 0) && (slot_word[`PG_F_CLASS] == `PG_CLASS_CTRL) &&
                      ((slot_word[`PG_F_OP] == `PG_CTRL_BR) || (slot_word[`PG_F_OP] == `PG_CTRL_LOOP) ||
                       (slot_word[`PG_F_OP] == `PG_CTRL_RETI) || (slot_word[`PG_F_OP] == `PG_CTRL_HALT)));
      slot_store[c] = (slot_word[`PG_F_CLASS] == `PG_CLASS_MEM) && (slot_word[`PG_F_OP] >= `PG_MEM_STW);
      slot_acc_read[c] = (slot_word[`PG_F_CLASS] == `PG_CLASS_MAC) &&
                         ((slot_word[`PG_F_OP] == `PG_MAC_MAC) || (slot_word[`PG_F_OP] == `PG_MAC_MSU) ||
                          (slot_word[`PG_F_OP] == `PG_MAC_ACCRD));
      slot_acc_read_index[c*2+:2] = (slot_word[`PG_F_OP] == `PG_MAC_ACCRD) ?
          slot_word[`PG_F_ACC_SRC] : slot_word[`PG_F_ACC];
      slot_acc_write[c] = (slot_word[`PG_F_CLASS] == `PG_CLASS_MAC) &&
                          ((slot_word[`PG_F_OP] == `PG_MAC_MAC) || (slot_word[`PG_F_OP] == `PG_MAC_MSU) ||
                           (slot_word[`PG_F_OP] == `PG_MAC_MACZ) || (slot_word[`PG_F_OP] == `PG_MAC_ACCWR));
      slot_acc_write_index[c*2+:2] = slot_word[`PG_F_ACC];
      // a unit that issued a load cannot write its port in the next issue cycle
      own_port_stall[c] = rr_load[c] && id_dest_valid_reg[c] && !id_dest_load_reg[c] &&
                          id_capable_reg[c*NU+c];
    end
  end

  wire             id_stall = (|slot_stall_a) || (|slot_stall_b) || (|own_port_stall) || ctrl_stall;

  // stage progress
  wire             id_go = frontend_enable && !boundary_block;
  wire             bad_bundle = id_illegal_reg || id_unrepairable_reg;

  // router
  wire [NU*NU-1:0] unit_select;
  wire [NU*NU-1:0] unit_capable;
  wire [   NU-1:0] unit_captured;
  wire [   NU-1:0] slot_capture;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   NU-1:0] slot_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             route_done;

  pg_router #(
      .NUM_UNITS(NU)
  ) u_router (
      .clk                 (clk),
      .rst_n               (rst_n),
      .advance             (id_go),
      .bundle_valid        (id_valid_reg && !bad_bundle),
      .interlock           (id_stall),
      .delay_only          (router_delay_only),
      .slot_execute        (id_execute_reg),
      .slot_idle           (slot_idle),
      .slot_load           (id_dest_load_reg),
      .slot_store          (slot_store),
      .slot_register_write (id_dest_valid_reg & ~id_dest_load_reg),
      .slot_acc_read       (slot_acc_read),
      .slot_acc_read_index (slot_acc_read_index),
      .slot_acc_write      (slot_acc_write),
      .slot_acc_write_index(slot_acc_write_index),
      .static_capable      (id_capable_reg),
      .slot_forward_a      (slot_forward_a),
      .slot_forward_b      (slot_forward_b),
      .fmap_path           (fmap_path),
      .unit_load_previous  (rr_load),
      .unit_select         (unit_select),
      .unit_captured       (unit_captured),
      .slot_capture        (slot_capture),
      .slot_pending        (slot_pending),
      .split               (split),
      .first               (route_first),
      .done                (route_done),
      .path_wait           (route_wait),
      .reroute             (route_reroute),
      .unit_capable        (unit_capable)
  );

  // duplicates on the lanes the router leaves idle
  wire [   NU-1:0] dup_valid;
  wire [NU*NU-1:0] dup_select;
  wire [ NU*3-1:0] dup_primary;
  wire [NU*`PG_CLASS_W-1:0] slot_class;

  genvar class_slot;
  generate
    for (class_slot = 0; class_slot < NU; class_slot = class_slot + 1) begin : g_slot_class
      assign slot_class[class_slot*`PG_CLASS_W+:`PG_CLASS_W] = id_slot_reg[class_slot*`PG_SLOT_W+29+:`PG_CLASS_W];
    end
  endgenerate

  pg_dup_choice #(
      .NUM_UNITS(NU),
      .DUP_EPOCH(DUP_EPOCH)
  ) u_dup_choice (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (dup_enable),
      .first         (route_first),
      .slot_class    (slot_class),
      .slot_idle     (slot_idle),
      .static_capable(id_capable_reg),
      .unit_capable  (unit_capable),
      .unit_select   (unit_select),
      .dup_valid     (dup_valid),
      .dup_select    (dup_select),
      .dup_primary   (dup_primary)
  );

  wire                route_step = route_first || (id_go && split);

  // lanes, each a one-hot slot select; a capturing lane reads its own slot and a duplicate lane
  // its primary's slot, both without executing
  reg     [NU*NU-1:0] lane_select;
  reg     [   NU-1:0] unit_execute;
  reg     [ NU*3-1:0] unit_capture_slot;
  integer             lane;
  integer             from;

  always @* begin
    lane_select = unit_select | dup_select;
    unit_capture_slot = {NU * 3{1'b0}};
    for (lane = 0; lane < NU; lane = lane + 1) begin
      lane_select[lane*NU+lane] = unit_select[lane*NU+lane] || slot_capture[lane];
      unit_execute[lane] = |unit_select[lane*NU+:NU];
      for (from = 0; from < NU; from = from + 1) begin
        if (unit_select[lane*NU+from]) begin
          unit_capture_slot[lane*3+:3] = unit_capture_slot[lane*3+:3] | from[2:0];
        end
      end
    end
  end

  reg     [  BUNDLE_W-1:0] unit_slot;
  reg     [     NU*32-1:0] unit_immediate;
  reg     [     NU*RW-1:0] unit_read_a;
  reg     [     NU*RW-1:0] unit_read_b;
  reg     [        NU-1:0] unit_use_a;
  reg     [        NU-1:0] unit_use_b;
  reg     [     NU*FW-1:0] unit_forward_a;
  reg     [     NU*FW-1:0] unit_forward_b;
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
    unit_slot = {BUNDLE_W{1'b0}};
    unit_immediate = {NU * 32{1'b0}};
    unit_read_a = {NU * RW{1'b0}};
    unit_read_b = {NU * RW{1'b0}};
    unit_use_a = {NU{1'b0}};
    unit_use_b = {NU{1'b0}};
    unit_forward_a = {NU * FW{1'b0}};
    unit_forward_b = {NU * FW{1'b0}};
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
        if (lane_select[x*NU+y]) begin
          rewritten = id_slot_reg[y*`PG_SLOT_W+:`PG_SLOT_W];
          if (slot_rewrite[y]) begin
            rewritten = {`PG_CLASS_ALU, `PG_ALU_MOVI, rewritten[25:16], 16'd0};
          end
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
      // a delayed operation takes its captured operands, never a path
      if (unit_captured[x]) begin
        unit_forward_a[x*FW+:FW] = {FW{1'b0}};
        unit_forward_b[x*FW+:FW] = {FW{1'b0}};
      end
    end

    // only executing lanes are tracked in flight
    unit_write = unit_write & unit_execute;
    unit_load = unit_load & unit_execute;
    unit_pred_write = unit_pred_write & unit_execute;
  end

  pg_scoreboard #(
      .NUM_UNITS(NU)
  ) u_scoreboard (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold           (hold),
      .issue_valid    (issue_valid_reg),
      .unit_write     (unit_write),
      .unit_load      (unit_load),
      .unit_multiply  (unit_multiply),
      .unit_predicated(unit_predicated),
      .unit_index     (unit_index),
      .unit_pred_write(unit_pred_write),
      .unit_pred_index(unit_pred_index),
      .read_a_valid   (id_read_a_valid_reg),
      .read_a_index   (id_read_a_index_reg),
      .read_b_valid   (id_read_b_valid_reg),
      .read_b_index   (id_read_b_index_reg),
      .ctrl_pred      (ctrl_pred),
      .ctrl_ra        (ctrl_ra),
      .slot_forward_a (slot_forward_a),
      .slot_forward_b (slot_forward_b),
      .slot_stall_a   (slot_stall_a),
      .slot_stall_b   (slot_stall_b),
      .rr_load        (rr_load),
      .pred_busy      (pred_busy),
      .register_busy  (register_busy),
      .pipeline_empty (pipeline_empty)
  );

  assign frontend_enable = !hold && !external_busy;
  assign id_issue = route_done;
  assign id_move = id_go && (!id_valid_reg || route_done);
  assign id_valid = id_valid_reg;
  assign id_illegal = id_illegal_reg;
  assign id_unrepairable = id_unrepairable_reg;
  assign id_mark = id_mark_reg;
  assign id_split = split;
  assign id_pc = id_pc_reg;

  // control outcome, taken in the first issue cycle
  wire branch_now = ctrl_taken && ((id_ctrl_op_reg == `PG_CTRL_BR) ||
                                   (id_ctrl_op_reg == `PG_CTRL_CALL) ||
                                   (id_ctrl_op_reg == `PG_CTRL_JR) ||
                                   (id_ctrl_op_reg == `PG_CTRL_RETI));
  wire [`PG_PC_W-1:0] target_now = (id_ctrl_op_reg == `PG_CTRL_JR) ? ctrl_read_data[`PG_PC_W-1:0] :
                                   (id_ctrl_op_reg == `PG_CTRL_RETI) ? sr_epc : id_branch_target_reg;
  wire setup_now = ctrl_taken && ((id_ctrl_op_reg == `PG_CTRL_LOOP) || ctrl_loopr);
  wire [15:0] count_now = ctrl_loopr ? ctrl_read_data[15:0] : id_loop_count_reg;
  wire halt_now = ctrl_taken && (id_ctrl_op_reg == `PG_CTRL_HALT);
  wire reti_now = ctrl_taken && (id_ctrl_op_reg == `PG_CTRL_RETI);

  always @(posedge clk) begin
    if (route_first) begin
      kept_branch_reg <= branch_now;
      kept_target_reg <= target_now;
      kept_setup_reg  <= setup_now;
      kept_count_reg  <= count_now;
      kept_halt_reg   <= halt_now;
      kept_reti_reg   <= reti_now;
      kept_cycles_reg <= sr_cycles;
    end
  end

  assign id_branch = split ? kept_branch_reg : branch_now;
  assign id_branch_target = split ? kept_target_reg : target_now;
  assign id_setup = split ? kept_setup_reg : setup_now;
  assign id_setup_level = id_loop_level_reg;
  assign id_setup_count = split ? kept_count_reg : count_now;
  assign id_setup_start = id_return_reg;
  assign id_setup_end = id_loop_end_reg;
  assign id_halt = split ? kept_halt_reg : halt_now;
  assign id_reti = split ? kept_reti_reg : reti_now;

  // issue packet
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= {NU{1'b0}};
    end else if (!hold) begin
      issue_valid_reg <= route_step ? unit_execute : {NU{1'b0}};
    end
  end

  // bundle entry is reported once, in its first RR cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_bundle_valid_reg <= 1'b0;
    end else begin
      issue_bundle_valid_reg <= route_first;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_capture_reg  <= {NU{1'b0}};
      issue_captured_reg <= {NU{1'b0}};
    end else if (!hold) begin
      issue_capture_reg  <= slot_capture;
      issue_captured_reg <= unit_captured;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_dup_valid_reg   <= {NU{1'b0}};
      issue_dup_primary_reg <= {NU * 3{1'b0}};
    end else if (!hold) begin
      issue_dup_valid_reg   <= route_first ? dup_valid : {NU{1'b0}};
      issue_dup_primary_reg <= route_first ? dup_primary : {NU * 3{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (route_step) begin
      issue_capture_slot_reg <= unit_capture_slot;
    end
  end

  always @(posedge clk) begin
    if (route_step) begin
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
  assign issue_capture      = issue_capture_reg;
  assign issue_captured     = issue_captured_reg;
  assign issue_capture_slot = issue_capture_slot_reg;
  assign issue_dup_valid    = issue_dup_valid_reg;
  assign issue_dup_primary  = issue_dup_primary_reg;

endmodule
