`include "pg_defs.vh"

module pg_dup_checker #(
    parameter int NUM_UNITS = 6,
    parameter int DUP_EPOCH = `PG_DUP_EPOCH,
    parameter logic [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic test_mode,
    input logic core_halted,
    input logic [`PG_DUP_CTRL_W-1:0] dup_ctrl,
    input logic [`PG_DUP_CLEAR_W-1:0] dup_clear,
    input logic [`PG_DUP_STATUS_W-1:0] dup_status,
    input logic [31:0] dup_pairs,
    input logic [31:0] dup_mismatches,
    input logic [31:0] dup_record,
    input logic [NUM_UNITS*3-1:0] dup_suspect,
    input logic [NUM_UNITS*3-1:0] dup_participants,
    input logic dup_event,
    input logic route_first,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] id_slot,
    input logic [`PG_PC_W-1:0] id_pc,
    input logic issue_valid,
    input logic [`PG_PC_W-1:0] issue_pc,
    input logic [NUM_UNITS-1:0] issue_unit_valid,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input logic [NUM_UNITS*32-1:0] issue_imm,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    input logic [NUM_UNITS-1:0] issue_use_a,
    input logic [NUM_UNITS-1:0] issue_use_b,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    input logic [NUM_UNITS-1:0] issue_dup_valid,
    input logic [NUM_UNITS*3-1:0] issue_dup_primary,
    input logic [NUM_UNITS-1:0] rf_write_enable,
    input logic [NUM_UNITS-1:0] rf_write_load,
    input logic [NUM_UNITS-1:0] pred_write_enable,
    input logic [NUM_UNITS-1:0] acc_write_enable,
    input logic [NUM_UNITS-1:0] result_wrote,
    input logic [NUM_UNITS*3-1:0] fmap_op,
    input logic [NUM_UNITS*2-1:0] fmap_mux,
    input logic [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path
);

  localparam int NU = NUM_UNITS;
  localparam int SlotWidth = `PG_SLOT_W;
  localparam int ForwardWidth = 2 * NU;
  localparam int AluShiftBound = 4;
  localparam int MacBound = 5;

  // tests that plant a field fault set this through the hierarchy
  bit mismatch_expected_ok = 1'b0;

  // pairs that reach their compare stage, counted at edges without hold
  int unsigned pairs_expected;

  typedef struct packed {
    logic valid;
    logic mac;
    logic [2:0] primary;
    logic [1:0] operator_class;
    logic [`PG_PC_W-1:0] pc;
    logic [31:0] stamp;
  } pair_t;

  // operation decode from the slot word
  function automatic logic is_candidate(input logic [31:0] word);
    return word[`PG_F_CLASS] == `PG_CLASS_ALU || word[`PG_F_CLASS] == `PG_CLASS_SHIFT ||
        word[`PG_F_CLASS] == `PG_CLASS_MAC;
  endfunction

  function automatic logic [1:0] operator_of(input logic [31:0] word);
    return 2'(word[`PG_F_CLASS] - `PG_CLASS_ALU);
  endfunction

  function automatic logic reads_a(input logic [31:0] word);
    case (word[`PG_F_CLASS])
      `PG_CLASS_ALU:
      case (word[`PG_F_OP])
        `PG_ALU_RR: return word[`PG_F_FN] != `PG_FN_MFSR;
        `PG_ALU_MOVI: return 1'b0;
        default: return 1'b1;
      endcase
      `PG_CLASS_SHIFT: return 1'b1;
      `PG_CLASS_MAC: return word[`PG_F_OP] != `PG_MAC_ACCRD;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic reads_b(input logic [31:0] word);
    case (word[`PG_F_CLASS])
      `PG_CLASS_ALU:
      return (word[`PG_F_OP] == `PG_ALU_RR && word[`PG_F_FN] <= `PG_FN_MAXU) ||
          word[`PG_F_OP] == `PG_ALU_CMP;
      `PG_CLASS_SHIFT: return word[`PG_F_OP] == `PG_SHIFT_RR;
      `PG_CLASS_MAC: return word[`PG_F_OP] <= `PG_MAC_MACZ;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic writes_register(input logic [31:0] word);
    case (word[`PG_F_CLASS])
      `PG_CLASS_ALU: return word[`PG_F_OP] != `PG_ALU_CMP && word[`PG_F_OP] != `PG_ALU_CMPI;
      `PG_CLASS_SHIFT: return 1'b1;
      `PG_CLASS_MAC: return word[`PG_F_OP] == `PG_MAC_MUL || word[`PG_F_OP] == `PG_MAC_ACCRD;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_load(input logic [31:0] word);
    return word[`PG_F_CLASS] == `PG_CLASS_MEM && word[`PG_F_OP] <= `PG_MEM_LDBU;
  endfunction

  function automatic logic unit_idle(input logic [31:0] word, input int unit);
    if (word[`PG_F_CLASS] == `PG_CLASS_NOP) return 1'b1;
    return unit == 0 && word[`PG_F_CLASS] == `PG_CLASS_CTRL &&
        (word[`PG_F_OP] == `PG_CTRL_BR || word[`PG_F_OP] == `PG_CTRL_LOOP ||
         word[`PG_F_OP] == `PG_CTRL_RETI || word[`PG_F_OP] == `PG_CTRL_HALT);
  endfunction

  // conditions 1 and 2 of the capability rule
  function automatic logic static_capable(input logic [31:0] word, input int unit,
                                          input logic [NU*3-1:0] operator_faults,
                                          input logic [NU*2-1:0] mux_faults);
    int operator_class;
    operator_class = int'(operator_of(word));
    if (!is_candidate(word)) return 1'b0;
    if (!UNIT_OPS[3*unit+operator_class] || operator_faults[3*unit+operator_class]) return 1'b0;
    if (reads_a(word) && mux_faults[2*unit+`PG_OPERAND_A]) return 1'b0;
    if (reads_b(word) && mux_faults[2*unit+`PG_OPERAND_B]) return 1'b0;
    return 1'b1;
  endfunction

  // condition 3: the forwarding selects of a lane against the paths into a unit
  function automatic logic paths_healthy(input logic [ForwardWidth-1:0] select_a,
                                         input logic [ForwardWidth-1:0] select_b, input int unit,
                                         input logic [NU*NU*4-1:0] path_faults);
    for (int producer = 0; producer < NU; producer++)
    for (int path = 0; path < 2; path++) begin
      if (select_a[path*NU+producer] && path_faults[((2*unit+`PG_OPERAND_A)*NU+producer)*2+path])
        return 1'b0;
      if (select_b[path*NU+producer] && path_faults[((2*unit+`PG_OPERAND_B)*NU+producer)*2+path])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [NU*3-1:0] operator_bits(input pair_t pair, input int unit);
    logic [NU*3-1:0] bits;
    bits = '0;
    bits[3*int'(pair.primary)+int'(pair.operator_class)] = 1'b1;
    bits[3*unit+int'(pair.operator_class)] = 1'b1;
    return bits;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // rotation from the cycle count since reset release
  int unsigned epoch_count_reg;
  int unsigned rotation_reg;
  logic epoch_end;

  assign epoch_end = epoch_count_reg == DUP_EPOCH - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count_reg <= 0;
      rotation_reg <= 0;
    end else if (epoch_end) begin
      epoch_count_reg <= 0;
      rotation_reg <= (rotation_reg == NU - 1) ? 0 : rotation_reg + 1;
    end else begin
      epoch_count_reg <= epoch_count_reg + 1;
    end
  end

  // the RR stage as the checker sees it: loaded at every edge without hold
  logic first_reg;
  logic enable_reg;
  logic loaded_reg;
  logic [NU*SlotWidth-1:0] bundle_reg;
  logic [`PG_PC_W-1:0] bundle_pc_reg;
  int unsigned rotation_issue_reg;
  logic [NU-1:0] load_previous_reg;
  logic packet_valid_reg;
  logic packet_valid;
  int unsigned issues_done_reg;
  logic [NU-1:0] lane_load;

  // issue_valid of the core marks only the first cycle of a packet in RR
  assign packet_valid = loaded_reg ? issue_valid : packet_valid_reg;

  always_comb begin
    for (int unit = 0; unit < NU; unit++)
    lane_load[unit] = issue_unit_valid[unit] && is_load(issue_slot[SlotWidth*unit+:SlotWidth]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
      enable_reg <= 1'b0;
      loaded_reg <= 1'b1;
      bundle_reg <= '0;
      bundle_pc_reg <= '0;
      rotation_issue_reg <= 0;
      load_previous_reg <= '0;
      packet_valid_reg <= 1'b0;
      issues_done_reg <= 0;
    end else begin
      loaded_reg <= !hold;
      packet_valid_reg <= packet_valid;
      if (packet_valid && !hold) issues_done_reg <= issues_done_reg + 1;
      if (!hold) begin
        first_reg <= route_first;
        load_previous_reg <= lane_load;
        if (route_first) begin
          enable_reg <= dup_ctrl[`PG_DUP_CTRL_ENABLE] && !test_mode;
          bundle_reg <= id_slot;
          bundle_pc_reg <= id_pc;
          rotation_issue_reg <= rotation_reg;
        end
      end
    end
  end

  // expected choice of the first issue cycle in RR
  logic [  NU-1:0] choice_valid;
  logic [NU*3-1:0] choice_primary;
  logic [  NU-1:0] refused_path;
  logic [  NU-1:0] refused_load;

  always_comb begin
    choice_valid   = '0;
    choice_primary = '0;
    refused_path   = '0;
    refused_load   = '0;
    if (first_reg && enable_reg) begin
      for (int unit = 0; unit < NU; unit++) begin
        int pick;
        logic [31:0] word;
        logic own;
        logic paths;
        logic port_free;
        pick = -1;
        word = '0;
        if (unit_idle(bundle_reg[SlotWidth*unit+:SlotWidth], unit) && !issue_unit_valid[unit]) begin
          for (int step = 0; step < NU; step++) begin
            int slot;
            slot = int'((rotation_issue_reg + unit + step) % NU);
            if (pick < 0 && static_capable(
                    bundle_reg[SlotWidth*slot+:SlotWidth], unit, fmap_op, fmap_mux
                ))
              pick = slot;
          end
        end
        if (pick >= 0) begin
          word = bundle_reg[SlotWidth*pick+:SlotWidth];
          own = issue_unit_valid[pick];
          paths = paths_healthy(
            issue_forward_a[ForwardWidth*pick+:ForwardWidth],
            issue_forward_b[ForwardWidth*pick+:ForwardWidth],
            unit,
            fmap_path
          );
          port_free = !(load_previous_reg[unit] && writes_register(word));
          if (own && paths && port_free) begin
            choice_valid[unit] = 1'b1;
            choice_primary[3*unit+:3] = 3'(pick);
          end
          refused_path[unit] = own && !paths;
          refused_load[unit] = own && !port_free;
        end
      end
    end
  end

  // last choice, kept for debugging
  logic [NU-1:0] last_choice_valid;
  logic [NU*3-1:0] last_choice_primary;
  logic [`PG_PC_W-1:0] last_choice_pc;
  logic primaries_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_choice_valid <= '0;
      last_choice_primary <= '0;
      last_choice_pc <= '0;
    end else if (first_reg && enable_reg && loaded_reg) begin
      last_choice_valid <= choice_valid;
      last_choice_primary <= choice_primary;
      last_choice_pc <= bundle_pc_reg;
    end
  end

  always_comb begin
    primaries_match = 1'b1;
    for (int unit = 0; unit < NU; unit++)
    if (choice_valid[unit] && issue_dup_primary[3*unit+:3] != choice_primary[3*unit+:3])
      primaries_match = 1'b0;
  end

  // duplicate lanes in RR
  for (genvar unit = 0; unit < NU; unit++) begin : g_lane
    logic [2:0] primary;
    logic primary_known;
    logic [31:0] word;
    logic [1:0] operator_class;
    logic same_fields;
    logic copy_ok;
    logic operator_ok;
    logic mux_a_ok;
    logic mux_b_ok;
    logic paths_ok;

    assign primary = issue_dup_primary[3*unit+:3];
    assign primary_known = int'(primary) < NU && int'(primary) != unit;
    assign word = issue_slot[SlotWidth*unit+:SlotWidth];
    assign operator_class = operator_of(word);
    assign same_fields = primary_known &&
        word == issue_slot[SlotWidth*primary+:SlotWidth] &&
        issue_imm[32*unit+:32] == issue_imm[32*primary+:32] &&
        issue_read_a[`PG_REG_IDX_W*unit+:`PG_REG_IDX_W] ==
            issue_read_a[`PG_REG_IDX_W*primary+:`PG_REG_IDX_W] &&
        issue_read_b[`PG_REG_IDX_W*unit+:`PG_REG_IDX_W] ==
            issue_read_b[`PG_REG_IDX_W*primary+:`PG_REG_IDX_W] &&
        issue_use_a[unit] == issue_use_a[primary] && issue_use_b[unit] == issue_use_b[primary] &&
        issue_forward_a[ForwardWidth*unit+:ForwardWidth] ==
            issue_forward_a[ForwardWidth*primary+:ForwardWidth] &&
        issue_forward_b[ForwardWidth*unit+:ForwardWidth] ==
            issue_forward_b[ForwardWidth*primary+:ForwardWidth];
    assign copy_ok = same_fields && issue_unit_valid[primary];
    assign operator_ok = UNIT_OPS[3*unit+operator_class] && !fmap_op[3*unit+operator_class];
    assign mux_a_ok = !fmap_mux[2*unit+`PG_OPERAND_A];
    assign mux_b_ok = !fmap_mux[2*unit+`PG_OPERAND_B];
    assign paths_ok = paths_healthy(
        issue_forward_a[ForwardWidth*unit+:ForwardWidth],
        issue_forward_b[ForwardWidth*unit+:ForwardWidth],
        unit,
        fmap_path
    );

    a_lane_idle :
    assert property (issue_dup_valid[unit] |-> !issue_unit_valid[unit])
    else $error("unit %0d carries a duplicate and a primary operation", unit);

    a_primary_zero :
    assert property (!issue_dup_valid[unit] |-> primary == '0)
    else $error("lane %0d names a primary unit without a duplicate", unit);

    a_lane_class :
    assert property (issue_dup_valid[unit] |-> is_candidate(word))
    else $error("duplicate on unit %0d copies no ALU, SHIFT or MAC operation", unit);

    a_lane_copy :
    assert property (issue_dup_valid[unit] |-> copy_ok)
    else $error("duplicate on unit %0d differs from its primary lane", unit);

    // never on a faulty element
    a_operator_healthy :
    assert property (issue_dup_valid[unit] |-> operator_ok)
    else $error("duplicate on unit %0d uses an operator absent or marked faulty", unit);

    a_mux_a_healthy :
    assert property (issue_dup_valid[unit] && (reads_a(word) || issue_use_a[unit]) |-> mux_a_ok)
    else $error("duplicate on unit %0d reads operand A through a faulty read-port mux", unit);

    a_mux_b_healthy :
    assert property (issue_dup_valid[unit] && (reads_b(word) || issue_use_b[unit]) |-> mux_b_ok)
    else $error("duplicate on unit %0d reads operand B through a faulty read-port mux", unit);

    a_paths_healthy :
    assert property (issue_dup_valid[unit] |-> paths_ok)
    else $error("duplicate on unit %0d takes a forwarding path marked faulty", unit);
  end

  // pairs from RR to their compare stage
  pair_t issue_pair[NU];
  pair_t execute1_pair[NU];
  pair_t execute2_pair[NU];
  pair_t execute3_pair[NU];
  pair_t compare_pair[2*NU];
  pair_t report_pair[2*NU];
  pair_t reported_pair[2*NU];
  int compare_count;

  always_comb begin
    for (int unit = 0; unit < NU; unit++) begin
      issue_pair[unit].valid = issue_dup_valid[unit];
      issue_pair[unit].mac = issue_slot[SlotWidth*unit+29+:3] == `PG_CLASS_MAC;
      issue_pair[unit].primary = issue_dup_primary[3*unit+:3];
      issue_pair[unit].operator_class = operator_of(issue_slot[SlotWidth*unit+:SlotWidth]);
      issue_pair[unit].pc = issue_pc;
      issue_pair[unit].stamp = issues_done_reg;
    end

    // report order: MAC pairs in EX3 first, then EX2, each by duplicate unit
    compare_count = 0;
    for (int unit = 0; unit < NU; unit++) begin
      compare_pair[unit] = execute3_pair[unit];
      compare_pair[NU+unit] = execute2_pair[unit];
      compare_pair[NU+unit].valid = execute2_pair[unit].valid && !execute2_pair[unit].mac;
      compare_count += int'(compare_pair[unit].valid) + int'(compare_pair[NU+unit].valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NU; index++) begin
        execute1_pair[index] <= '0;
        execute2_pair[index] <= '0;
        execute3_pair[index] <= '0;
      end
      for (int index = 0; index < 2 * NU; index++) begin
        report_pair[index]   <= '0;
        reported_pair[index] <= '0;
      end
      pairs_expected <= 0;
    end else begin
      reported_pair <= report_pair;
      for (int index = 0; index < 2 * NU; index++) begin
        report_pair[index] <= compare_pair[index];
        if (hold) report_pair[index].valid <= 1'b0;
      end
      if (!hold) begin
        execute1_pair <= issue_pair;
        execute2_pair <= execute1_pair;
        for (int unit = 0; unit < NU; unit++) begin
          execute3_pair[unit] <= execute2_pair[unit];
          execute3_pair[unit].valid <= execute2_pair[unit].valid && execute2_pair[unit].mac;
        end
        pairs_expected <= pairs_expected + compare_count;
      end
    end
  end

  // a duplicate changes no state
  for (genvar unit = 0; unit < NU; unit++) begin : g_isolation
    a_no_predicate_write :
    assert property (execute1_pair[unit].valid |-> !pred_write_enable[unit])
    else $error("duplicate on unit %0d writes a predicate in EX1", unit);

    a_no_register_write :
    assert property (execute2_pair[unit].valid |-> !rf_write_enable[unit] || rf_write_load[unit])
    else $error("duplicate on unit %0d writes a register in EX2", unit);

    a_no_accumulator_write :
    assert property (execute2_pair[unit].valid |-> !acc_write_enable[unit])
    else $error("duplicate on unit %0d writes an accumulator in EX2", unit);

    a_no_result_path :
    assert property (execute2_pair[unit].valid |-> !result_wrote[unit])
    else $error("duplicate on unit %0d sets its result path", unit);
  end

  // report registers as they were before the last edge
  logic [`PG_DUP_STATUS_W-1:0] status_reg;
  logic [31:0] record_reg;
  logic [31:0] mismatches_reg;
  logic [NU*3-1:0] suspect_reg;
  logic [NU*3-1:0] participants_reg;
  logic [`PG_DUP_CLEAR_W-1:0] clear_reg;
  logic halt_enable_reg;
  logic halted_reg;
  int unsigned pairs_reported_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= '0;
      record_reg <= '0;
      mismatches_reg <= '0;
      suspect_reg <= '0;
      participants_reg <= '0;
      clear_reg <= '0;
      halt_enable_reg <= 1'b0;
      halted_reg <= 1'b0;
      pairs_reported_reg <= 0;
    end else begin
      status_reg <= dup_status;
      record_reg <= dup_record;
      mismatches_reg <= dup_mismatches;
      suspect_reg <= dup_suspect;
      participants_reg <= dup_participants;
      clear_reg <= dup_clear;
      halt_enable_reg <= dup_ctrl[`PG_DUP_CTRL_HALT];
      halted_reg <= core_halted;
      pairs_reported_reg <= pairs_expected;
    end
  end

  // what the report of the last cycle must have done
  int reported_count;
  logic [31:0] mismatch_delta;
  logic report_mismatch;
  logic report_first;
  logic report_race;
  logic [2:0] report_classes;
  logic [NU*3-1:0] reported_bits;
  logic [NU*3-1:0] record_bits;
  logic record_listed;
  logic record_is_first;
  logic all_mismatched;
  logic record_ok;
  logic suspect_ok;
  logic [NU*3-1:0] participants_expected;

  assign mismatch_delta = dup_mismatches - mismatches_reg;
  assign report_mismatch = mismatch_delta != 0;
  assign report_first = report_mismatch &&
      (!status_reg[`PG_DUP_STATUS_MISMATCH] || clear_reg[`PG_DUP_CLEAR_MISMATCH]);
  assign report_race = report_mismatch && status_reg[`PG_DUP_STATUS_MISMATCH] &&
      clear_reg[`PG_DUP_CLEAR_MISMATCH];
  assign all_mismatched = mismatch_delta == 32'(reported_count);
  assign participants_expected =
      (clear_reg[`PG_DUP_CLEAR_PARTICIPANTS] ? '0 : participants_reg) | reported_bits;

  always_comb begin
    logic first_seen;
    reported_count = 0;
    report_classes = '0;
    reported_bits = '0;
    record_bits = '0;
    record_listed = 1'b0;
    record_is_first = 1'b0;
    first_seen = 1'b0;
    for (int index = 0; index < 2 * NU; index++) begin
      pair_t pair;
      logic  match;
      pair = reported_pair[index];
      if (pair.valid) begin
        reported_count++;
        report_classes[pair.operator_class] = 1'b1;
        reported_bits |= operator_bits(pair, index % NU);
        match = dup_record[`PG_DUP_RECORD_PC] == pair.pc &&
            dup_record[`PG_DUP_RECORD_PRIMARY] == pair.primary &&
            int'(dup_record[`PG_DUP_RECORD_DUPLICATE]) == index % NU &&
            dup_record[`PG_DUP_RECORD_OPERATOR] == pair.operator_class;
        if (match) begin
          record_listed = 1'b1;
          record_bits   = operator_bits(pair, index % NU);
          if (!first_seen) record_is_first = 1'b1;
        end
        first_seen = 1'b1;
      end
    end
  end

  always_comb begin
    // the record takes a pair of the report, the first when all of them mismatched
    if (report_first)
      record_ok = dup_record[`PG_DUP_RECORD_VALID] && record_listed &&
          (!all_mismatched || record_is_first);
    else record_ok = dup_record == record_reg;

    // the suspect mask grows by the operators of mismatching pairs, or restarts with a clear
    if (!report_mismatch)
      suspect_ok = dup_suspect == (clear_reg[`PG_DUP_CLEAR_MISMATCH] ? '0 : suspect_reg);
    else if (clear_reg[`PG_DUP_CLEAR_MISMATCH]) suspect_ok = (dup_suspect & ~reported_bits) == '0;
    else
      suspect_ok = (dup_suspect & ~reported_bits & ~suspect_reg) == '0 &&
          (suspect_reg & ~dup_suspect) == '0;
    if (report_first && (record_bits & ~dup_suspect) != '0) suspect_ok = 1'b0;
    if (report_mismatch && all_mismatched && (reported_bits & ~dup_suspect) != '0)
      suspect_ok = 1'b0;
  end

  // halt within the bound of issue cycles after the mismatching bundle
  logic halt_request;
  logic halt_pending_reg;
  int unsigned halt_deadline_reg;
  int unsigned request_deadline;
  logic halt_pending;
  int unsigned halt_deadline;

  assign halt_request = report_mismatch && halt_enable_reg && !core_halted;

  always_comb begin
    request_deadline = all_mismatched ? '1 : 0;
    for (int index = 0; index < 2 * NU; index++) begin
      int unsigned limit;
      limit = reported_pair[index].stamp + (reported_pair[index].mac ? MacBound : AluShiftBound);
      if (reported_pair[index].valid) begin
        if (all_mismatched && limit < request_deadline) request_deadline = limit;
        if (!all_mismatched && limit > request_deadline) request_deadline = limit;
      end
    end
    halt_pending  = halt_pending_reg || halt_request;
    halt_deadline = halt_deadline_reg;
    if (halt_request && (!halt_pending_reg || request_deadline < halt_deadline_reg))
      halt_deadline = request_deadline;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || core_halted) begin
      halt_pending_reg  <= 1'b0;
      halt_deadline_reg <= 0;
    end else begin
      halt_pending_reg  <= halt_pending;
      halt_deadline_reg <= halt_deadline;
    end
  end

  // every pair compared before the core reports halted
  logic pairs_in_flight;

  always_comb begin
    pairs_in_flight = 1'b0;
    for (int unit = 0; unit < NU; unit++)
    if (issue_pair[unit].valid || execute1_pair[unit].valid || execute2_pair[unit].valid ||
        execute3_pair[unit].valid)
      pairs_in_flight = 1'b1;
  end

  a_pairs_done_at_halt :
  assert property (core_halted && !halted_reg |-> !pairs_in_flight)
  else $error("core reports halted with a duplicate pair not yet compared");

  // checks that print the values of the failing cycle
  always @(posedge clk) begin
    if (rst_n) begin
      a_first_issue_in_rr :
      assert (!first_reg || (packet_valid && issue_pc == bundle_pc_reg))
      else $error("RR holds no first issue cycle of bundle 0x%0h after route_first", bundle_pc_reg);

      a_choice :
      assert (issue_dup_valid == choice_valid && primaries_match)
      else
        $error(
            "bundle 0x%0h rotation %0d: duplicates on units %b, expected %b (primaries %h, expected %h)",
            bundle_pc_reg,
            rotation_issue_reg,
            issue_dup_valid,
            choice_valid,
            issue_dup_primary,
            choice_primary
        );

      a_pairs :
      assert (dup_pairs == pairs_reported_reg)
      else $error("DUP_PAIRS is %0d, expected %0d", dup_pairs, pairs_reported_reg);

      a_mismatches_within_pairs :
      assert (mismatch_delta <= 32'(reported_count))
      else
        $error(
            "DUP_MISMATCHES went from %0d to %0d with %0d pairs reported",
            mismatches_reg,
            dup_mismatches,
            reported_count
        );

      a_no_mismatch :
      assert (!report_mismatch || mismatch_expected_ok)
      else $error("mismatch reported with no field fault planted, DUP_RECORD 0x%h", dup_record);

      a_mismatch_flag :
      assert (dup_status[`PG_DUP_STATUS_MISMATCH] == (report_mismatch ||
          (status_reg[`PG_DUP_STATUS_MISMATCH] && !clear_reg[`PG_DUP_CLEAR_MISMATCH])))
      else $error("DUP_STATUS.MISMATCH is %0d against the flag rule", dup_status[0]);

      a_event :
      assert (dup_event == report_first)
      else $error("dup_event is %0d where the report expects %0d", dup_event, report_first);

      a_record :
      assert (record_ok)
      else
        $error(
            "DUP_RECORD 0x%h after 0x%h, first mismatch %0d, pairs of the report %0d",
            dup_record,
            record_reg,
            report_first,
            reported_count
        );

      a_suspect :
      assert (suspect_ok)
      else
        $error(
            "DUP_SUSPECT 0x%h after 0x%h, operators of the report 0x%h",
            dup_suspect,
            suspect_reg,
            reported_bits
        );

      a_participants :
      assert (dup_participants == participants_expected)
      else $error("DUP_PARTICIPANTS 0x%h, expected 0x%h", dup_participants, participants_expected);

      a_halted_flag :
      assert (dup_status[`PG_DUP_STATUS_HALTED] == ((report_mismatch && halt_enable_reg) ||
          (status_reg[`PG_DUP_STATUS_HALTED] && !clear_reg[`PG_DUP_CLEAR_HALTED])))
      else $error("DUP_STATUS.HALTED is %0d against the flag rule", dup_status[1]);

      a_halt_bound :
      assert (!(halt_pending && first_reg) || issues_done_reg <= halt_deadline)
      else
        $error(
            "bundle 0x%0h issues %0d issue cycles past the bound after a halting mismatch",
            issue_pc,
            issues_done_reg - halt_deadline
        );
    end
  end

endmodule

bind pg_core pg_dup_checker #(
    .NUM_UNITS(NUM_UNITS),
    .DUP_EPOCH(DUP_EPOCH),
    .UNIT_OPS (UNIT_OPS)
) u_dup_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hold(hold),
    .test_mode(test_mode),
    .core_halted(core_halted),
    .dup_ctrl(dup_ctrl),
    .dup_clear(dup_clear),
    .dup_status(dup_status),
    .dup_pairs(dup_pairs),
    .dup_mismatches(dup_mismatches),
    .dup_record(dup_record),
    .dup_suspect(dup_suspect),
    .dup_participants(dup_participants),
    .dup_event(dup_event),
    .route_first(u_frontend.u_decode.route_first),
    .id_slot(u_frontend.u_decode.id_slot_reg),
    .id_pc(u_frontend.u_decode.id_pc_reg),
    .issue_valid(issue_valid),
    .issue_pc(issue_pc),
    .issue_unit_valid(issue_unit_valid),
    .issue_slot(issue_slot),
    .issue_imm(issue_imm),
    .issue_read_a(issue_read_a),
    .issue_read_b(issue_read_b),
    .issue_use_a(issue_use_a),
    .issue_use_b(issue_use_b),
    .issue_forward_a(issue_forward_a),
    .issue_forward_b(issue_forward_b),
    .issue_dup_valid(issue_dup_valid),
    .issue_dup_primary(issue_dup_primary),
    .rf_write_enable(rf_write_enable),
    .rf_write_load(rf_write_load),
    .pred_write_enable(pred_write_enable),
    .acc_write_enable(acc_write_enable),
    .result_wrote(u_exec.result_wrote),
    .fmap_op(fmap_op),
    .fmap_mux(fmap_mux),
    .fmap_path(fmap_path)
);
