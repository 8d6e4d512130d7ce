`include "pg_defs.vh"

// Compare and report of duplicated execution against a cycle model written from the
// specification (On-line duplicated execution: Compare and Report, and the DUP registers'
// meeting table). The testbench plays the units' check registers: each pair's two values are
// driven only while its bundle is in the compare stage, and every other unit shows a new random
// value in every cycle.
module exec_dup_tb;

  parameter int NumUnits = 6;
  parameter int RandomCycles = 30000;

  localparam int CheckWidth = `PG_DUP_CHECK_W;
  localparam int MacCheckWidth = `PG_DUP_MAC_CHECK_W;
  localparam int PcWidth = `PG_PC_W;
  localparam int ClassWidth = `PG_CLASS_W;
  localparam int OperatorAlu = `PG_OPERATOR_ALU;
  localparam int OperatorShift = `PG_OPERATOR_SHIFT;
  localparam int OperatorMac = `PG_OPERATOR_MAC;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // compare inputs
  logic hold;
  logic [NumUnits-1:0] rr_dup_valid;
  logic [NumUnits*3-1:0] rr_dup_primary;
  logic [NumUnits*ClassWidth-1:0] rr_class;
  logic [PcWidth-1:0] rr_pc;
  logic [NumUnits*CheckWidth-1:0] check_value;
  logic [NumUnits*MacCheckWidth-1:0] mac_check_value;

  // compare outputs
  logic [4:0] report_pairs;
  logic [4:0] report_mismatches;
  logic report_first_valid;
  logic [PcWidth-1:0] report_first_pc;
  logic [2:0] report_first_primary;
  logic [2:0] report_first_duplicate;
  logic [`PG_DUP_OPERATOR_W-1:0] report_first_operator;
  logic [NumUnits*3-1:0] report_suspect;
  logic [NumUnits*3-1:0] report_participants;

  // report
  logic halt_enable;
  logic [`PG_DUP_CLEAR_W-1:0] clear;
  logic [`PG_DUP_STATUS_W-1:0] dup_status;
  logic [31:0] dup_pairs;
  logic [31:0] dup_mismatches;
  logic [31:0] dup_record;
  logic [NumUnits*3-1:0] dup_suspect;
  logic [NumUnits*3-1:0] dup_participants;
  logic dup_event;
  logic halt_request;

  pg_dup_compare #(
      .NUM_UNITS(NumUnits)
  ) u_compare (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hold                  (hold),
      .rr_dup_valid          (rr_dup_valid),
      .rr_dup_primary        (rr_dup_primary),
      .rr_class              (rr_class),
      .rr_pc                 (rr_pc),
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
      .NUM_UNITS(NumUnits)
  ) u_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .halt_enable           (halt_enable),
      .clear                 (clear),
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
      .halt_request          (halt_request)
  );

  int checks;
  int failures;
  int cycle;

  task automatic expect_equal(logic [63:0] actual, logic [63:0] expected, string what);
    checks++;
    if (actual !== expected) begin
      failures++;
      if (failures <= 30)
        $error("cycle %0d, %s: got %0h, expected %0h", cycle, what, actual, expected);
    end
  endtask

  // one bundle in RR: its duplicate lanes and the values of the units' check registers that the
  // pairs define, a slot class on every lane, duplicate or not
  class Bundle;
    bit [PcWidth-1:0] pc;
    bit [ClassWidth-1:0] lane_class[NumUnits];
    bit pair[NumUnits];
    int primary[NumUnits];
    int operator_of[NumUnits];
    bit differ[NumUnits];
    bit check_set[NumUnits];
    bit mac_set[NumUnits];
    logic [CheckWidth-1:0] check[NumUnits];
    logic [MacCheckWidth-1:0] mac[NumUnits];

    function new(bit [PcWidth-1:0] bundle_pc);
      pc = bundle_pc;
      foreach (pair[lane]) begin
        lane_class[lane] = `PG_CLASS_NOP;
        pair[lane] = 1'b0;
        primary[lane] = $urandom_range(0, 7);
        operator_of[lane] = 0;
        differ[lane] = 1'b0;
        check_set[lane] = 1'b0;
        mac_set[lane] = 1'b0;
      end
    endfunction

    function automatic int operator_of_class(bit [ClassWidth-1:0] value);
      if (value == `PG_CLASS_SHIFT) return OperatorShift;
      if (value == `PG_CLASS_MAC) return OperatorMac;
      return OperatorAlu;
    endfunction

    // a primary operation on its own lane, with its check register value
    function void put_primary(int lane, bit [ClassWidth-1:0] value);
      lane_class[lane] = value;
      if (value == `PG_CLASS_MAC) begin
        mac[lane] = {$urandom, $urandom, $urandom};
        mac_set[lane] = 1'b1;
      end else if (value == `PG_CLASS_ALU || value == `PG_CLASS_SHIFT) begin
        check[lane] = {$urandom, $urandom};
        check_set[lane] = 1'b1;
      end
    endfunction

    // a duplicate of the primary on lane source, differing in one bit when asked
    function void put_duplicate(int lane, int source, bit mismatch);
      int flipped;
      lane_class[lane] = lane_class[source];
      pair[lane] = 1'b1;
      primary[lane] = source;
      operator_of[lane] = operator_of_class(lane_class[source]);
      differ[lane] = mismatch;
      if (operator_of[lane] == OperatorMac) begin
        mac[lane] = mac[source];
        flipped   = $urandom_range(0, MacCheckWidth - 1);
        if (mismatch) mac[lane][flipped] = !mac[lane][flipped];
        mac_set[lane] = 1'b1;
      end else begin
        check[lane] = check[source];
        flipped = $urandom_range(0, CheckWidth - 1);
        if (mismatch) check[lane][flipped] = !check[lane][flipped];
        check_set[lane] = 1'b1;
      end
    endfunction
  endclass

  // expected compare output of one edge
  typedef struct {
    int pairs;
    int mismatches;
    bit first_valid;
    bit [PcWidth-1:0] first_pc;
    int first_primary;
    int first_duplicate;
    int first_operator;
    bit [NumUnits*3-1:0] suspect;
    bit [NumUnits*3-1:0] participants;
  } compare_result_t;

  // pipeline model: RR, EX1, EX2 (alu and shift compare), EX3 (mac compare)
  Bundle stage[4];
  Bundle empty_bundle;
  compare_result_t shown;

  // report model
  bit model_mismatch;
  bit model_halted;
  bit model_event;
  bit [31:0] model_pairs;
  bit [31:0] model_mismatches;
  bit model_record_valid;
  bit [PcWidth-1:0] model_record_pc;
  int model_record_primary;
  int model_record_duplicate;
  int model_record_operator;
  bit [NumUnits*3-1:0] model_suspect;
  bit [NumUnits*3-1:0] model_participants;

  // scenario counts, each must be reached
  int seen_clear_race;
  int seen_events;
  int seen_both_stages;
  int seen_held_compare;
  int seen_halt_clear_race;
  int seen_suppressed;
  int seen_pairs_wrap;
  int seen_mismatches_wrap;
  int halt_pulses;

  // stimulus knobs
  int bundle_percent;
  int duplicate_percent;
  int mismatch_percent;
  int hold_percent;
  int clear_percent;
  int halt_percent;
  bit [PcWidth-1:0] next_pc;
  Bundle scripted[$];
  int clear_on_report;
  bit [`PG_DUP_CLEAR_W-1:0] scripted_clear;

  function automatic Bundle random_bundle();
    Bundle made;
    int primaries[$];
    int source;
    made = new(next_pc);
    next_pc++;
    foreach (made.pair[lane]) begin
      if ($urandom_range(0, 99) < 55) begin
        case ($urandom_range(
            0, 4
        ))
          0: made.put_primary(lane, `PG_CLASS_ALU);
          1: made.put_primary(lane, `PG_CLASS_SHIFT);
          2: made.put_primary(lane, `PG_CLASS_MAC);
          3: made.put_primary(lane, `PG_CLASS_MEM);
          default: made.put_primary(lane, `PG_CLASS_CTRL);
        endcase
        if (made.lane_class[lane] inside {`PG_CLASS_ALU, `PG_CLASS_SHIFT, `PG_CLASS_MAC})
          primaries.push_back(lane);
      end
    end
    foreach (made.pair[lane]) begin
      if (made.lane_class[lane] == `PG_CLASS_NOP && primaries.size() != 0 && $urandom_range(
              0, 99
          ) < duplicate_percent) begin
        source = primaries[$urandom_range(0, primaries.size()-1)];
        made.put_duplicate(lane, source, $urandom_range(0, 99) < mismatch_percent);
      end
    end
    return made;
  endfunction

  function automatic Bundle next_bundle();
    if (scripted.size() != 0) return scripted.pop_front();
    if ($urandom_range(0, 99) < bundle_percent) return random_bundle();
    return empty_bundle;
  endfunction

  // the compare's result for the edge at the end of this cycle
  function automatic bit compared_in(int index, int lane);
    if (!stage[index].pair[lane]) return 1'b0;
    return (stage[index].operator_of[lane] == OperatorMac) == (index == 3);
  endfunction

  function automatic bit stage_compares(int index, bit mismatch_only);
    for (int lane = 0; lane < NumUnits; lane++)
    if (compared_in(index, lane) && (stage[index].differ[lane] || !mismatch_only)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic compare_result_t expected_compare();
    compare_result_t result;
    result = '{default: 0};
    if (hold) return result;

    // ex2 holds the alu and shift pairs, ex3 the mac pairs
    for (int index = 2; index <= 3; index++) begin
      for (int lane = 0; lane < NumUnits; lane++) begin
        if (compared_in(index, lane)) begin
          result.pairs++;
          result.participants[lane*3+stage[index].operator_of[lane]] = 1'b1;
          result.participants[stage[index].primary[lane]*3+stage[index].operator_of[lane]] = 1'b1;
          if (stage[index].differ[lane]) begin
            result.mismatches++;
            result.suspect[lane*3+stage[index].operator_of[lane]] = 1'b1;
            result.suspect[stage[index].primary[lane]*3+stage[index].operator_of[lane]] = 1'b1;
          end
        end
      end
    end

    // first mismatch: the older bundle in ex3, then the lower duplicate lane
    for (int index = 3; index >= 2 && !result.first_valid; index--) begin
      for (int lane = 0; lane < NumUnits && !result.first_valid; lane++) begin
        if (compared_in(index, lane) && stage[index].differ[lane]) begin
          result.first_valid = 1'b1;
          result.first_pc = stage[index].pc;
          result.first_primary = stage[index].primary[lane];
          result.first_duplicate = lane;
          result.first_operator = stage[index].operator_of[lane];
        end
      end
    end
    return result;
  endfunction

  // inputs of one cycle: RR from the model, each unit's check registers from the bundle in its
  // compare stage, or a new random value
  task automatic drive_inputs();
    for (int lane = 0; lane < NumUnits; lane++) begin
      rr_dup_valid[lane] = stage[0].pair[lane];
      rr_dup_primary[lane*3+:3] = 3'(stage[0].primary[lane]);
      rr_class[lane*ClassWidth+:ClassWidth] = stage[0].lane_class[lane];
      check_value[lane*CheckWidth+:CheckWidth] = stage[2].check_set[lane] ? stage[2].check[lane] :
          CheckWidth'({$urandom, $urandom});
      mac_check_value[lane*MacCheckWidth+:MacCheckWidth] = stage[3].mac_set[lane] ?
          stage[3].mac[lane] : MacCheckWidth'({$urandom, $urandom, $urandom});
    end
    rr_pc = stage[0].pc;
  endtask

  task automatic check_outputs();
    expect_equal(64'(report_pairs), 64'(shown.pairs), "compared pairs");
    expect_equal(64'(report_mismatches), 64'(shown.mismatches), "mismatching pairs");
    expect_equal(64'(report_first_valid), 64'(shown.first_valid), "first mismatch valid");
    if (shown.first_valid) begin
      expect_equal(64'(report_first_pc), 64'(shown.first_pc), "first mismatch bundle");
      expect_equal(64'(report_first_primary), 64'(shown.first_primary), "first mismatch primary");
      expect_equal(64'(report_first_duplicate), 64'(shown.first_duplicate),
                   "first mismatch duplicate");
      expect_equal(64'(report_first_operator), 64'(shown.first_operator),
                   "first mismatch operator");
    end
    expect_equal(64'(report_suspect), 64'(shown.suspect), "suspect of the cycle");
    expect_equal(64'(report_participants), 64'(shown.participants), "participants of the cycle");
    expect_equal(64'(dup_status[`PG_DUP_STATUS_MISMATCH]), 64'(model_mismatch), "MISMATCH");
    expect_equal(64'(dup_status[`PG_DUP_STATUS_HALTED]), 64'(model_halted), "HALTED");
    expect_equal(64'(dup_pairs), 64'(model_pairs), "DUP_PAIRS");
    expect_equal(64'(dup_mismatches), 64'(model_mismatches), "DUP_MISMATCHES");
    expect_equal(64'(dup_record[`PG_DUP_RECORD_VALID]), 64'(model_record_valid), "record VALID");
    expect_equal(64'(dup_record[`PG_DUP_RECORD_PC]), 64'(model_record_pc), "record bundle");
    expect_equal(64'(dup_record[`PG_DUP_RECORD_PRIMARY]), 64'(model_record_primary),
                 "record primary");
    expect_equal(64'(dup_record[`PG_DUP_RECORD_DUPLICATE]), 64'(model_record_duplicate),
                 "record duplicate");
    expect_equal(64'(dup_record[`PG_DUP_RECORD_OPERATOR]), 64'(model_record_operator),
                 "record operator");
    expect_equal(64'(dup_record & 32'h7FC8_8C00), 64'd0, "record reserved bits");
    expect_equal(64'(dup_suspect), 64'(model_suspect), "DUP_SUSPECT");
    expect_equal(64'(dup_participants), 64'(model_participants), "DUP_PARTICIPANTS");
    expect_equal(64'(dup_event), 64'(model_event), "event");
  endtask

  // one clock cycle: drive, check the combinational halt request, take the edge, step the models
  task automatic step();
    compare_result_t next_shown;
    bit take;
    @(negedge clk);
    cycle++;
    if (scripted.size() == 0 && $urandom_range(0, 99) < hold_percent) hold = 1'b1;
    else hold = 1'b0;
    for (int bit_index = 0; bit_index < `PG_DUP_CLEAR_W; bit_index++)
      clear[bit_index] = $urandom_range(0, 999) < clear_percent;
    clear |= scripted_clear;
    scripted_clear = '0;
    if (clear_on_report >= 0 && shown.first_valid && shown.first_pc == PcWidth'(clear_on_report)) begin
      clear[`PG_DUP_CLEAR_MISMATCH] = 1'b1;
      clear_on_report = -1;
    end
    if ($urandom_range(0, 99) < halt_percent) halt_enable = !halt_enable;
    drive_inputs();
    #1;
    expect_equal(64'(halt_request), 64'(shown.first_valid && halt_enable), "halt request");
    if (halt_request) halt_pulses++;

    // the edge
    next_shown = expected_compare();
    take = shown.first_valid && (!model_mismatch || clear[`PG_DUP_CLEAR_MISMATCH]);
    if (shown.first_valid && model_mismatch && clear[`PG_DUP_CLEAR_MISMATCH]) seen_clear_race++;
    if (shown.first_valid && model_mismatch && !clear[`PG_DUP_CLEAR_MISMATCH]) seen_suppressed++;
    if (shown.first_valid && halt_enable && clear[`PG_DUP_CLEAR_HALTED]) seen_halt_clear_race++;
    if (32'(model_pairs + 32'(shown.pairs)) < model_pairs) seen_pairs_wrap++;
    if (32'(model_mismatches + 32'(shown.mismatches)) < model_mismatches) seen_mismatches_wrap++;
    if (hold && (stage_compares(2, 1'b0) || stage_compares(3, 1'b0))) seen_held_compare++;
    if (!hold && stage_compares(2, 1'b1) && stage_compares(3, 1'b1)) seen_both_stages++;
    if (take) seen_events++;
    model_mismatch = shown.first_valid || (model_mismatch && !clear[`PG_DUP_CLEAR_MISMATCH]);
    model_halted = (shown.first_valid && halt_enable) ||
        (model_halted && !clear[`PG_DUP_CLEAR_HALTED]);
    model_event = take;
    model_pairs += 32'(shown.pairs);
    model_mismatches += 32'(shown.mismatches);
    if (take) begin
      model_record_valid = 1'b1;
      model_record_pc = shown.first_pc;
      model_record_primary = shown.first_primary;
      model_record_duplicate = shown.first_duplicate;
      model_record_operator = shown.first_operator;
    end
    model_suspect = (clear[`PG_DUP_CLEAR_MISMATCH] ? '0 : model_suspect) | shown.suspect;
    model_participants = (clear[`PG_DUP_CLEAR_PARTICIPANTS] ? '0 : model_participants) |
        shown.participants;
    shown = next_shown;
    if (!hold) begin
      stage[3] = stage[2];
      stage[2] = stage[1];
      stage[1] = stage[0];
      stage[0] = next_bundle();
    end
    @(posedge clk);
    #1;
    check_outputs();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // a bundle with the given duplicates: lanes[i] duplicates sources[i] of class classes[i]
  function automatic Bundle directed_bundle(int lanes[$], int sources[$],
                                            bit [ClassWidth-1:0] classes[$], bit mismatches[$]);
    Bundle made;
    made = new(next_pc);
    next_pc++;
    foreach (sources[i]) made.put_primary(sources[i], classes[i]);
    foreach (lanes[i]) made.put_duplicate(lanes[i], sources[i], mismatches[i]);
    return made;
  endfunction

  task automatic drain();
    repeat (6) scripted.push_back(empty_bundle);
    while (scripted.size() != 0) step();
    run_cycles(2);
  endtask

  task automatic expect_record(bit [PcWidth-1:0] pc, int primary, int duplicate, int operator_index,
                               string what);
    expect_equal(64'(dup_record[`PG_DUP_RECORD_VALID]), 64'd1, {what, ": VALID"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_PC]), 64'(pc), {what, ": bundle"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_PRIMARY]), 64'(primary), {what, ": primary"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_DUPLICATE]), 64'(duplicate), {what, ": duplicate"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_OPERATOR]), 64'(operator_index), {what, ": operator"
                 });
  endtask

  // directed cases, each then checked against the spec's outcome in so many words
  task automatic directed_cases();
    Bundle first_bundle;
    Bundle second_bundle;
    bit [31:0] pairs_before;
    int events_before;

    // reset values
    expect_equal(64'(dup_record), 64'd0, "record after reset");
    expect_equal(64'(dup_status), 64'd0, "status after reset");

    // first mismatch: an alu pair, lane 3 duplicating slot 0
    first_bundle = directed_bundle('{3}, '{0}, '{`PG_CLASS_ALU}, '{1'b1});
    scripted.push_back(first_bundle);
    events_before = seen_events;
    drain();
    expect_record(first_bundle.pc, 0, 3, OperatorAlu, "first alu mismatch");
    expect_equal(64'(seen_events - events_before), 64'd1, "one event for the first mismatch");
    expect_equal(64'(dup_suspect), 64'((1 << (0 * 3 + OperatorAlu)) | (1 << (3 * 3 + OperatorAlu))),
                 "suspect of the first mismatch");

    // a second mismatch with MISMATCH set neither takes the record nor raises the event
    second_bundle = directed_bundle('{2}, '{1}, '{`PG_CLASS_SHIFT}, '{1'b1});
    scripted.push_back(second_bundle);
    events_before = seen_events;
    drain();
    expect_record(first_bundle.pc, 0, 3, OperatorAlu, "record kept while MISMATCH is set");
    expect_equal(64'(seen_events - events_before), 64'd0, "no event while MISMATCH is set");

    // host clear in the cycle of the report of a mismatching shift pair
    second_bundle = directed_bundle('{4}, '{1}, '{`PG_CLASS_SHIFT}, '{1'b1});
    scripted.push_back(second_bundle);
    clear_on_report = second_bundle.pc;
    events_before   = seen_events;
    drain();
    expect_equal(64'(clear_on_report < 0), 64'd1, "clear met the report");
    expect_equal(64'(dup_status[`PG_DUP_STATUS_MISMATCH]), 64'd1, "MISMATCH after the clear race");
    expect_record(second_bundle.pc, 1, 4, OperatorShift, "record of the clear race");
    expect_equal(64'(seen_events - events_before), 64'd1, "one event for the clear race");
    expect_equal(64'(dup_suspect),
                 64'((1 << (1 * 3 + OperatorShift)) | (1 << (4 * 3 + OperatorShift))),
                 "suspect holds only the new pair");

    // order: a mac bundle in ex3 and an alu bundle in ex2 at the same edge
    scripted_clear = 3'b001;
    run_cycles(1);
    first_bundle = directed_bundle('{NumUnits - 1, 3}, '{0, 1}, '{`PG_CLASS_MAC, `PG_CLASS_MAC},
                                   '{1'b1, 1'b1});
    second_bundle =
        directed_bundle('{2, 4}, '{0, 1}, '{`PG_CLASS_ALU, `PG_CLASS_SHIFT}, '{1'b1, 1'b1});
    scripted.push_back(first_bundle);
    scripted.push_back(second_bundle);
    drain();
    expect_record(first_bundle.pc, 1, 3, OperatorMac, "mac pair in ex3 first, lower lane first");

    // within ex2, the lower duplicate lane comes first
    scripted_clear = 3'b001;
    run_cycles(1);
    second_bundle =
        directed_bundle('{4, 2}, '{0, 1}, '{`PG_CLASS_SHIFT, `PG_CLASS_ALU}, '{1'b1, 1'b1});
    scripted.push_back(second_bundle);
    drain();
    expect_record(second_bundle.pc, 1, 2, OperatorAlu, "lower duplicate lane first");

    // a held compare stage counts its pairs once
    pairs_before = dup_pairs;
    first_bundle = directed_bundle('{2, 3, 4}, '{0, 0, 1}, '{`PG_CLASS_ALU, `PG_CLASS_ALU,
                                                             `PG_CLASS_MAC}, '{1'b0, 1'b0, 1'b0});
    scripted.push_back(first_bundle);
    scripted.push_back(empty_bundle);
    step();
    step();
    hold_percent = 100;
    repeat (3) step();
    hold_percent = 0;
    step();
    hold_percent = 100;
    repeat (2) step();
    hold_percent = 0;
    drain();
    expect_equal(64'(dup_pairs - pairs_before), 64'd3, "three pairs counted once under hold");

    // HALTED, and a clear of HALTED that meets a halting mismatch
    halt_enable = 1'b1;
    scripted_clear = 3'b001;
    run_cycles(1);
    first_bundle = directed_bundle('{3}, '{1}, '{`PG_CLASS_ALU}, '{1'b1});
    scripted.push_back(first_bundle);
    drain();
    expect_equal(64'(dup_status[`PG_DUP_STATUS_HALTED]), 64'd1, "HALTED after a halting mismatch");
    expect_equal(64'(halt_pulses), 64'd1, "one halt request");
    scripted_clear = 3'b010;
    run_cycles(1);
    expect_equal(64'(dup_status[`PG_DUP_STATUS_HALTED]), 64'd0, "HALTED cleared");
    halt_enable = 1'b0;
  endtask

  initial begin
    int seed;
    checks = 0;
    failures = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    empty_bundle = new(0);
    foreach (stage[i]) stage[i] = empty_bundle;
    shown = '{default: 0};
    clear_on_report = -1;
    scripted_clear = '0;
    next_pc = PcWidth'($urandom);
    hold = 1'b0;
    halt_enable = 1'b0;
    clear = '0;
    drive_inputs();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs();

    // directed cases with no random holds, clears or halt changes
    bundle_percent = 0;
    hold_percent   = 0;
    clear_percent  = 0;
    halt_percent   = 0;
    directed_cases();

    // random traffic in phases: few mismatches, many mismatches and clears, then counters near
    // their wrap
    bundle_percent = 80;
    duplicate_percent = 60;
    mismatch_percent = 2;
    hold_percent = 20;
    clear_percent = 10;
    halt_percent = 2;
    run_cycles(RandomCycles / 3);
    mismatch_percent = 40;
    clear_percent = 150;
    run_cycles(RandomCycles / 3);
    // the counters are preset between two edges, which the test never leaves otherwise
    u_report.pairs_reg = 32'hFFFF_FF00;
    u_report.mismatches_reg = 32'hFFFF_FF80;
    model_pairs = 32'hFFFF_FF00;
    model_mismatches = 32'hFFFF_FF80;
    run_cycles(RandomCycles / 3);
    drain();

    $display(
        "dup compare and report, seed %0d: %0d cycles, %0d events, %0d clear races, %0d halt clear races, %0d suppressed reports, %0d cycles with both stages, %0d held compares",
        seed, cycle, seen_events, seen_clear_race, seen_halt_clear_race, seen_suppressed,
        seen_both_stages, seen_held_compare);
    if (seen_clear_race == 0 || seen_halt_clear_race == 0 || seen_suppressed == 0 ||
        seen_both_stages == 0 || seen_held_compare == 0 || seen_pairs_wrap == 0 ||
        seen_mismatches_wrap == 0)
      $error("a scenario was not reached");
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (checks == 0) $error("no checks ran");
    if (failures != 0) $fatal(1, "dup compare and report test failed");
    $finish;
  end

endmodule
