`include "pg_defs.vh"

module pg_engine_prep #(
    parameter NUM_UNITS = 6,
    parameter NUM_REGS  = 64
) (
    input wire clk,
    input wire rst_n,

    input wire history_clear,
    input wire match_enable,
    input wire need_enable,
    input wire cap_enable,
    input wire history_push,

    input wire [NUM_UNITS*`PG_SLOT_W-1:0] bundle,
    input wire [ NUM_UNITS*`PG_OPS_W-1:0] unit_ops,
    input wire [ NUM_UNITS*`PG_OPS_W-1:0] fmap_op,
    input wire [         2*NUM_UNITS-1:0] fmap_mux,
    input wire [    `PG_MAX_UNITS*32-1:0] fmap_path_words,
    input wire [         3*NUM_UNITS-1:0] placement,

    output wire                           illegal,
    output wire [          NUM_UNITS-1:0] slot_nop,
    output wire [          NUM_UNITS-1:0] slot_store,
    output wire [          NUM_UNITS-1:0] unit_node,
    output wire [NUM_UNITS*NUM_UNITS-1:0] cap_stay,
    output wire [NUM_UNITS*NUM_UNITS-1:0] cap_move
);

  localparam NU = NUM_UNITS;
  localparam IW = 3;
  localparam RW = `PG_REG_IDX_W;
  localparam PW = `PG_PRED_IDX_W;
  localparam DEPTH = 4;
  localparam MATCH_DEPTH = 3;
  localparam DIST_W = 3;
  localparam [DIST_W-1:0] DIST_MAX = 3'd7;
  localparam OPERANDS = 2 * NU;
  localparam MATCH_W = OPERANDS * MATCH_DEPTH * NU;
  localparam NEED_W = 2 * NU;
  localparam FIRST_LS = NU - 2;

  // slot decode, of which the engine needs only the register fields
  // verilator lint_off UNUSEDSIGNAL
  wire [      NU-1:0] decode_execute;
  wire [      NU-1:0] decode_mfsr;
  wire [      NU-1:0] decode_predicated;
  wire [      NU-1:0] decode_dest_valid;
  wire [   NU*RW-1:0] decode_dest_index;
  wire [      NU-1:0] decode_dest_load;
  wire [      NU-1:0] decode_dest_multiply;
  wire [      NU-1:0] decode_read_a_valid;
  wire [   NU*RW-1:0] decode_read_a_index;
  wire [      NU-1:0] decode_read_b_valid;
  wire [   NU*RW-1:0] decode_read_b_index;
  wire [      NU-1:0] decode_pred_write_valid;
  wire [   NU*PW-1:0] decode_pred_write_index;
  wire [   NU*32-1:0] decode_immediate;
  wire                decode_illegal;
  wire                decode_ctrl_valid;
  wire [         2:0] decode_ctrl_op;
  wire [`PG_PC_W-1:0] decode_branch_target;
  wire [`PG_PC_W-1:0] decode_return_address;
  wire [`PG_PC_W-1:0] decode_loop_end;
  wire                decode_loop_level;
  wire [        15:0] decode_loop_count;
  // verilator lint_on UNUSEDSIGNAL

  // the mix of the target core is checked below, so decode sees every operator
  pg_predecode #(
      .NUM_UNITS(NU),
      .NUM_REGS (NUM_REGS),
      .UNIT_OPS ({NU{3'b111}})
  ) u_predecode (
      .bundle          (bundle),
      .pc              ({`PG_PC_W{1'b0}}),
      .slot_execute    (decode_execute),
      .slot_mfsr       (decode_mfsr),
      .slot_predicated (decode_predicated),
      .dest_valid      (decode_dest_valid),
      .dest_index      (decode_dest_index),
      .dest_load       (decode_dest_load),
      .dest_multiply   (decode_dest_multiply),
      .read_a_valid    (decode_read_a_valid),
      .read_a_index    (decode_read_a_index),
      .read_b_valid    (decode_read_b_valid),
      .read_b_index    (decode_read_b_index),
      .pred_write_valid(decode_pred_write_valid),
      .pred_write_index(decode_pred_write_index),
      .immediate       (decode_immediate),
      .illegal         (decode_illegal),
      .ctrl_valid      (decode_ctrl_valid),
      .ctrl_op         (decode_ctrl_op),
      .branch_target   (decode_branch_target),
      .return_address  (decode_return_address),
      .loop_end        (decode_loop_end),
      .loop_level      (decode_loop_level),
      .loop_count      (decode_loop_count)
  );

  // decoded bundle, held through the search
  reg [NU-1:0] slot_class_nop_reg;
  reg [NU-1:0] slot_class_alu_reg;
  reg [NU-1:0] slot_class_shift_reg;
  reg [NU-1:0] slot_class_mac_reg;
  reg [NU-1:0] slot_class_mem_reg;
  reg [NU-1:0] slot_store_reg;
  reg [NU-1:0] slot_predicated_reg;
  reg [NU-1:0] dest_valid_reg;
  reg [NU*RW-1:0] dest_index_reg;
  reg [NU-1:0] dest_load_reg;
  reg [NU-1:0] dest_multiply_reg;
  reg [NU-1:0] read_a_valid_reg;
  reg [NU-1:0] read_b_valid_reg;
  reg [NU-1:0] pred_write_valid_reg;
  reg [NU*PW-1:0] pred_write_index_reg;
  reg control_slot_reg;
  reg loop_setup_reg;
  reg illegal_reg;

  // history of the bundles before, as rewritten, youngest first
  reg [DEPTH*NU-1:0] history_dest_valid_reg;
  reg [DEPTH*NU*RW-1:0] history_dest_index_reg;
  reg [DEPTH*NU-1:0] history_load_reg;
  reg [DEPTH*NU-1:0] history_multiply_reg;
  reg [DEPTH*NU-1:0] history_predicated_reg;
  reg [DEPTH*NU-1:0] history_pred_write_valid_reg;
  reg [DEPTH*NU*PW-1:0] history_pred_write_index_reg;
  reg [DEPTH*DIST_W-1:0] history_gap_reg;
  reg [MATCH_DEPTH+1:0] history_loop_reg;

  // match stage
  reg [MATCH_W-1:0] match_reg;
  reg [OPERANDS*MATCH_DEPTH-1:0] match_load_reg;
  reg [OPERANDS*MATCH_DEPTH-1:0] match_multiply_reg;
  reg [OPERANDS*MATCH_DEPTH-1:0] match_sure_reg;
  reg [DEPTH-1:0] jump_plain_reg;
  reg [DEPTH-1:0] jump_load_reg;
  reg [1:0] control_pred_reg;
  reg multicycle_reg;
  reg [1:0] entry_reg;
  reg [DEPTH*DIST_W-1:0] distance_reg;

  // need stage
  reg [OPERANDS*NEED_W-1:0] need_reg;
  reg [NU-1:0] ls_block_reg;
  reg [DIST_W-1:0] gap_reg;

  // capability stage
  reg [NU*NU-1:0] cap_stay_reg;
  reg [NU*NU-1:0] cap_move_reg;

  // match against the history
  reg [MATCH_W-1:0] match_next;
  reg [OPERANDS*MATCH_DEPTH-1:0] match_load_next;
  reg [OPERANDS*MATCH_DEPTH-1:0] match_multiply_next;
  reg [OPERANDS*MATCH_DEPTH-1:0] match_sure_next;
  reg [DEPTH-1:0] jump_plain_next;
  reg [DEPTH-1:0] jump_load_next;
  reg [1:0] control_pred_next;
  reg multicycle_next;
  reg [DEPTH*DIST_W-1:0] distance_next;
  reg [NU-1:0] mix_illegal;
  reg operand_valid;
  reg [RW-1:0] operand_index;
  reg hit;
  reg [DIST_W:0] distance_sum;

  // verilator lint_off UNUSEDSIGNAL
  wire [`PG_SLOT_W-1:0] slot0 = bundle[`PG_SLOT_W-1:0];
  // verilator lint_on UNUSEDSIGNAL
  wire slot0_control = (slot0[`PG_F_CLASS] == `PG_CLASS_CTRL);
  wire slot0_jump_read = slot0_control &&
                         ((slot0[`PG_F_OP] == `PG_CTRL_JR) || (slot0[`PG_F_OP] == `PG_CTRL_LOOPR));
  wire slot0_loop = slot0_control &&
                    ((slot0[`PG_F_OP] == `PG_CTRL_LOOP) || (slot0[`PG_F_OP] == `PG_CTRL_LOOPR));
  wire [PW-1:0] slot0_pred = slot0[`PG_F_PRED];
  wire [RW-1:0] slot0_ra = slot0[`PG_F_RA];

  integer o;
  integer k;
  integer j;
  integer p;

  always @* begin
    match_next = {MATCH_W{1'b0}};
    match_load_next = {OPERANDS * MATCH_DEPTH{1'b0}};
    match_multiply_next = {OPERANDS * MATCH_DEPTH{1'b0}};
    match_sure_next = {OPERANDS * MATCH_DEPTH{1'b0}};
    jump_plain_next = {DEPTH{1'b0}};
    jump_load_next = {DEPTH{1'b0}};
    control_pred_next = 2'b00;
    multicycle_next = 1'b0;
    mix_illegal = {NU{1'b0}};
    operand_valid = 1'b0;
    operand_index = {RW{1'b0}};
    hit = 1'b0;

    for (o = 0; o < NU; o = o + 1) begin
      case (bundle[o*`PG_SLOT_W+29+:3])
        `PG_CLASS_ALU:   mix_illegal[o] = !unit_ops[o*`PG_OPS_W+`PG_OPS_ALU];
        `PG_CLASS_SHIFT: mix_illegal[o] = !unit_ops[o*`PG_OPS_W+`PG_OPS_SHIFT];
        `PG_CLASS_MAC:   mix_illegal[o] = !unit_ops[o*`PG_OPS_W+`PG_OPS_MAC];
        default:         mix_illegal[o] = 1'b0;
      endcase

      for (k = 0; k < 2; k = k + 1) begin
        operand_valid = (k == 0) ? decode_read_a_valid[o] : decode_read_b_valid[o];
        operand_index = (k == 0) ? decode_read_a_index[o*RW+:RW] : decode_read_b_index[o*RW+:RW];
        for (j = 0; j < MATCH_DEPTH; j = j + 1) begin
          for (p = 0; p < NU; p = p + 1) begin
            hit = operand_valid && history_dest_valid_reg[j*NU+p] &&
                  (history_dest_index_reg[(j*NU+p)*RW+:RW] == operand_index);
            match_next[((o*2+k)*MATCH_DEPTH+j)*NU+p] = hit;
            if (hit) begin
              match_load_next[(o*2+k)*MATCH_DEPTH+j] = match_load_next[(o*2+k)*MATCH_DEPTH+j] ||
                                                       history_load_reg[j*NU+p];
              match_multiply_next[(o*2+k)*MATCH_DEPTH+j] =
                  match_multiply_next[(o*2+k)*MATCH_DEPTH+j] || history_multiply_reg[j*NU+p];
              match_sure_next[(o*2+k)*MATCH_DEPTH+j] = match_sure_next[(o*2+k)*MATCH_DEPTH+j] ||
                                                       !history_predicated_reg[j*NU+p];
            end
          end
        end
      end

      // multi-cycle rule against the placement as read
      if ((o >= FIRST_LS) && history_load_reg[o] && decode_dest_valid[o] && !decode_dest_load[o]) begin
        multicycle_next = 1'b1;
      end
    end

    // control read port and predicate of a control operation
    for (j = 0; j < DEPTH; j = j + 1) begin
      for (p = 0; p < NU; p = p + 1) begin
        if (slot0_jump_read && history_dest_valid_reg[j*NU+p] &&
            (history_dest_index_reg[(j*NU+p)*RW+:RW] == slot0_ra)) begin
          if (history_load_reg[j*NU+p]) begin
            jump_load_next[j] = 1'b1;
          end else begin
            jump_plain_next[j] = 1'b1;
          end
        end
        if ((j < 2) && slot0_control && (slot0_pred != {PW{1'b0}}) &&
            history_pred_write_valid_reg[j*NU+p] &&
            (history_pred_write_index_reg[(j*NU+p)*PW+:PW] == slot0_pred)) begin
          control_pred_next[j] = 1'b1;
        end
      end
    end

    // issue distance of each older bundle without a wait
    distance_next = {DEPTH * DIST_W{1'b0}};
    distance_next[DIST_W-1:0] = 3'd1;
    for (j = 1; j < DEPTH; j = j + 1) begin
      distance_sum = {1'b0, distance_next[(j-1)*DIST_W+:DIST_W]} +
                     {1'b0, history_gap_reg[(j-1)*DIST_W+:DIST_W]};
      distance_next[j*DIST_W+:DIST_W] = distance_sum[DIST_W] ? DIST_MAX : distance_sum[DIST_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (match_enable) begin
      for (o = 0; o < NU; o = o + 1) begin
        slot_class_nop_reg[o] <= (bundle[o*`PG_SLOT_W+29+:3] == `PG_CLASS_NOP);
        slot_class_alu_reg[o] <= (bundle[o*`PG_SLOT_W+29+:3] == `PG_CLASS_ALU);
        slot_class_shift_reg[o] <= (bundle[o*`PG_SLOT_W+29+:3] == `PG_CLASS_SHIFT);
        slot_class_mac_reg[o] <= (bundle[o*`PG_SLOT_W+29+:3] == `PG_CLASS_MAC);
        slot_class_mem_reg[o] <= (bundle[o*`PG_SLOT_W+29+:3] == `PG_CLASS_MEM);
        slot_store_reg[o]       <= (bundle[o*`PG_SLOT_W+29+:3] == `PG_CLASS_MEM) &&
                                   (bundle[o*`PG_SLOT_W+26+:3] >= `PG_MEM_STW);
      end
      slot_predicated_reg <= decode_predicated;
      dest_valid_reg <= decode_dest_valid;
      dest_index_reg <= decode_dest_index;
      dest_load_reg <= decode_dest_load;
      dest_multiply_reg <= decode_dest_multiply;
      read_a_valid_reg <= decode_read_a_valid;
      read_b_valid_reg <= decode_read_b_valid;
      pred_write_valid_reg <= decode_pred_write_valid;
      pred_write_index_reg <= decode_pred_write_index;
      control_slot_reg <= slot0_control;
      loop_setup_reg <= slot0_loop;
      illegal_reg <= decode_illegal || (|mix_illegal);
      match_reg <= match_next;
      match_load_reg <= match_load_next;
      match_multiply_reg <= match_multiply_next;
      match_sure_reg <= match_sure_next;
      jump_plain_reg <= jump_plain_next;
      jump_load_reg <= jump_load_next;
      control_pred_reg <= control_pred_next;
      multicycle_reg <= multicycle_next;
      entry_reg <= {history_loop_reg[4], history_loop_reg[2]};
      distance_reg <= distance_next;
    end
  end

  // interlock wait of a fault-free core, then the forwarding paths each operand needs
  localparam WAITS = 5;

  reg [WAITS-1:0] stall;
  reg [2:0] wait_cycles;
  reg [DIST_W+2:0] shifted;
  reg [DEPTH*DIST_W-1:0] distance_final;
  reg [OPERANDS*NEED_W-1:0] need_next;
  reg [NU-1:0] ls_block_next;
  reg reach_writeback;
  reg reach_load;
  reg [DIST_W-1:0] at;
  integer w;
  integer op;

  always @* begin
    stall = {WAITS{1'b0}};
    shifted = {(DIST_W + 3) {1'b0}};
    at = {DIST_W{1'b0}};
    for (w = 0; w < WAITS; w = w + 1) begin
      if (multicycle_reg && (w == 0)) begin
        stall[w] = 1'b1;
      end
      for (j = 0; j < DEPTH; j = j + 1) begin
        shifted = {3'd0, distance_reg[j*DIST_W+:DIST_W]} + {3'd0, w[2:0]};
        if ((j < 2) && control_pred_reg[j] && (shifted <= 2)) begin
          stall[w] = 1'b1;
        end
        if (jump_plain_reg[j] && (shifted <= 3)) begin
          stall[w] = 1'b1;
        end
        if (jump_load_reg[j] && (shifted <= 4)) begin
          stall[w] = 1'b1;
        end
      end
      for (op = 0; op < OPERANDS; op = op + 1) begin
        for (j = 0; j < MATCH_DEPTH; j = j + 1) begin
          shifted = {3'd0, distance_reg[j*DIST_W+:DIST_W]} + {3'd0, w[2:0]};
          if ((shifted == 1) && (match_load_reg[op*MATCH_DEPTH+j] ||
                                 match_multiply_reg[op*MATCH_DEPTH+j])) begin
            stall[w] = 1'b1;
          end
          // a sure producer one cycle ahead hides an older load
          if ((shifted == 2) && match_load_reg[op*MATCH_DEPTH+j] &&
              !((w == 0) && match_sure_reg[op*MATCH_DEPTH])) begin
            stall[w] = 1'b1;
          end
        end
      end
    end

    wait_cycles = 3'd4;
    for (w = WAITS - 2; w >= 0; w = w - 1) begin
      if (!stall[w]) begin
        wait_cycles = w[2:0];
      end
    end

    for (j = 0; j < DEPTH; j = j + 1) begin
      shifted = {3'd0, distance_reg[j*DIST_W+:DIST_W]} + {3'd0, wait_cycles};
      distance_final[j*DIST_W+:DIST_W] = (shifted > {3'd0, DIST_MAX}) ? DIST_MAX : shifted[DIST_W-1:0];
    end

    need_next = {OPERANDS * NEED_W{1'b0}};
    reach_writeback = 1'b0;
    reach_load = 1'b0;
    for (op = 0; op < OPERANDS; op = op + 1) begin
      reach_writeback = !((distance_final[DIST_W-1:0] == 3'd1) && match_sure_reg[op*MATCH_DEPTH]);
      reach_load = reach_writeback;
      for (j = 0; j < MATCH_DEPTH; j = j + 1) begin
        if ((distance_final[j*DIST_W+:DIST_W] == 3'd2) && match_sure_reg[op*MATCH_DEPTH+j]) begin
          reach_load = 1'b0;
        end
      end
      for (j = 0; j < MATCH_DEPTH; j = j + 1) begin
        at = distance_final[j*DIST_W+:DIST_W];
        for (p = 0; p < NU; p = p + 1) begin
          if (match_reg[(op*MATCH_DEPTH+j)*NU+p]) begin
            if ((at == 3'd1) && !history_load_reg[j*NU+p] && !history_multiply_reg[j*NU+p]) begin
              need_next[op*NEED_W+2*p+`PG_PATH_RESULT] = 1'b1;
            end
            if ((at == 3'd2) && reach_writeback && !history_load_reg[j*NU+p]) begin
              need_next[op*NEED_W+2*p+`PG_PATH_WRITEBACK] = 1'b1;
            end
            if ((at == 3'd3) && reach_load && history_load_reg[j*NU+p]) begin
              need_next[op*NEED_W+2*p+`PG_PATH_WRITEBACK] = 1'b1;
            end
          end
        end
      end
    end

    // the loop end may have loaded any register three cycles before the third bundle of the body,
    // so every operand read there needs the write-back paths of both load-store units
    if (entry_reg[1]) begin
      for (o = 0; o < NU; o = o + 1) begin
        for (p = FIRST_LS; p < NU; p = p + 1) begin
          if (read_a_valid_reg[o]) begin
            need_next[(2*o+`PG_OPERAND_A)*NEED_W+2*p+`PG_PATH_WRITEBACK] = 1'b1;
          end
          if (read_b_valid_reg[o]) begin
            need_next[(2*o+`PG_OPERAND_B)*NEED_W+2*p+`PG_PATH_WRITEBACK] = 1'b1;
          end
        end
      end
    end

    // a loop body may follow its last bundle, so both load-store units count as busy there
    for (p = 0; p < NU; p = p + 1) begin
      ls_block_next[p] = (p >= FIRST_LS) &&
                         (entry_reg[0] || ((wait_cycles == 3'd0) && history_load_reg[p]));
    end
  end

  always @(posedge clk) begin
    if (need_enable) begin
      need_reg <= need_next;
      ls_block_reg <= ls_block_next;
      gap_reg <= wait_cycles + 3'd1;
    end
  end

  // capability of every operation on every unit
  reg [NU*NU-1:0] cap_stay_next;
  reg [NU*NU-1:0] cap_move_next;
  reg class_ok;
  reg mux_ok;
  reg path_ok;
  integer v;

  always @* begin
    class_ok = 1'b0;
    mux_ok = 1'b0;
    path_ok = 1'b0;
    cap_stay_next = {NU * NU{1'b0}};
    cap_move_next = {NU * NU{1'b0}};
    for (o = 0; o < NU; o = o + 1) begin
      for (v = 0; v < NU; v = v + 1) begin
        class_ok = slot_class_nop_reg[o] ||
                   (slot_class_alu_reg[o] && unit_ops[v*`PG_OPS_W+`PG_OPS_ALU] &&
                    !fmap_op[v*`PG_OPS_W+`PG_OPS_ALU]) ||
                   (slot_class_shift_reg[o] && unit_ops[v*`PG_OPS_W+`PG_OPS_SHIFT] &&
                    !fmap_op[v*`PG_OPS_W+`PG_OPS_SHIFT]) ||
                   (slot_class_mac_reg[o] && unit_ops[v*`PG_OPS_W+`PG_OPS_MAC] &&
                    !fmap_op[v*`PG_OPS_W+`PG_OPS_MAC]) ||
                   (slot_class_mem_reg[o] && (v >= FIRST_LS)) ||
                   (control_slot_reg && (o == 0) && (v == 0));
        mux_ok = !(read_a_valid_reg[o] && fmap_mux[2*v+`PG_OPERAND_A]) &&
                 !(read_b_valid_reg[o] && fmap_mux[2*v+`PG_OPERAND_B]);
        path_ok = !(|(need_reg[(2*o+`PG_OPERAND_A)*NEED_W+:NEED_W] &
                      fmap_path_words[v*32+16*`PG_OPERAND_A+:NEED_W])) &&
                  !(|(need_reg[(2*o+`PG_OPERAND_B)*NEED_W+:NEED_W] &
                      fmap_path_words[v*32+16*`PG_OPERAND_B+:NEED_W]));
        cap_stay_next[o*NU+v] = class_ok && mux_ok && path_ok;
        cap_move_next[o*NU+v] = class_ok && mux_ok && path_ok &&
                                !(ls_block_reg[v] && dest_valid_reg[o] && !dest_load_reg[o]);
      end
    end
  end

  always @(posedge clk) begin
    if (cap_enable) begin
      cap_stay_reg <= cap_stay_next;
      cap_move_reg <= cap_move_next;
    end
  end

  // history push of the bundle as rewritten, unit by unit
  reg [NU-1:0] push_dest_valid;
  reg [NU*RW-1:0] push_dest_index;
  reg [NU-1:0] push_load;
  reg [NU-1:0] push_multiply;
  reg [NU-1:0] push_predicated;
  reg [NU-1:0] push_pred_write_valid;
  reg [NU*PW-1:0] push_pred_write_index;
  reg [IW-1:0] source;

  always @* begin
    source = {IW{1'b0}};
    push_dest_valid = {NU{1'b0}};
    push_dest_index = {NU * RW{1'b0}};
    push_load = {NU{1'b0}};
    push_multiply = {NU{1'b0}};
    push_predicated = {NU{1'b0}};
    push_pred_write_valid = {NU{1'b0}};
    push_pred_write_index = {NU * PW{1'b0}};
    for (v = 0; v < NU; v = v + 1) begin
      source = placement[v*IW+:IW];
      for (o = 0; o < NU; o = o + 1) begin
        if (source == o[IW-1:0]) begin
          push_dest_valid[v] = dest_valid_reg[o] && !illegal_reg;
          push_dest_index[v*RW+:RW] = dest_index_reg[o*RW+:RW];
          push_load[v] = dest_load_reg[o];
          push_multiply[v] = dest_multiply_reg[o];
          push_predicated[v] = slot_predicated_reg[o];
          push_pred_write_valid[v] = pred_write_valid_reg[o] && !illegal_reg;
          push_pred_write_index[v*PW+:PW] = pred_write_index_reg[o*PW+:PW];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || history_clear) begin
      history_dest_valid_reg <= {DEPTH * NU{1'b0}};
      history_load_reg <= {DEPTH * NU{1'b0}};
      history_pred_write_valid_reg <= {DEPTH * NU{1'b0}};
      history_gap_reg <= {DEPTH{3'd1}};
      history_loop_reg <= {(MATCH_DEPTH + 2) {1'b0}};
    end else if (history_push) begin
      history_dest_valid_reg <= {history_dest_valid_reg[(DEPTH-1)*NU-1:0], push_dest_valid};
      history_load_reg <= {history_load_reg[(DEPTH-1)*NU-1:0], push_load & push_dest_valid};
      history_pred_write_valid_reg <= {
        history_pred_write_valid_reg[(DEPTH-1)*NU-1:0], push_pred_write_valid
      };
      history_gap_reg <= {history_gap_reg[(DEPTH-1)*DIST_W-1:0], gap_reg};
      history_loop_reg <= {history_loop_reg[MATCH_DEPTH:0], loop_setup_reg && !illegal_reg};
    end
  end

  always @(posedge clk) begin
    if (history_push) begin
      history_dest_index_reg <= {history_dest_index_reg[(DEPTH-1)*NU*RW-1:0], push_dest_index};
      history_multiply_reg <= {history_multiply_reg[(DEPTH-1)*NU-1:0], push_multiply};
      history_predicated_reg <= {history_predicated_reg[(DEPTH-1)*NU-1:0], push_predicated};
      history_pred_write_index_reg <= {
        history_pred_write_index_reg[(DEPTH-1)*NU*PW-1:0], push_pred_write_index
      };
    end
  end

  assign illegal = illegal_reg;
  assign slot_nop = slot_class_nop_reg;
  assign slot_store = slot_store_reg;
  assign unit_node = {{(NU - 1) {1'b1}}, !control_slot_reg};
  assign cap_stay = cap_stay_reg;
  assign cap_move = cap_move_reg;

endmodule
