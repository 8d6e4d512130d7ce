`include "pg_defs.vh"

// Duplicates through the execution cluster, the compare and the report: a duplicate lane runs
// its operator, writes no register, predicate or accumulator and never drives its result path,
// a pair compares equal whatever its predicate, and a stuck operator forced on either side of a
// pair is reported with its bundle, units and operator.
module exec_pair_tb;

  import pg_isa_pkg::*;

  localparam int NumUnits = 6;
  localparam int ForwardWidth = 2 * NumUnits;
  localparam int RegWidth = `PG_REG_IDX_W;
  localparam int PcWidth = `PG_PC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [NumUnits-1:0] issue_valid;
  logic [NumUnits*32-1:0] issue_slot;
  logic [NumUnits*32-1:0] issue_imm;
  logic [NumUnits*RegWidth-1:0] issue_read_a;
  logic [NumUnits*RegWidth-1:0] issue_read_b;
  logic [NumUnits-1:0] issue_use_a;
  logic [NumUnits-1:0] issue_use_b;
  logic [NumUnits-1:0] issue_dup;
  logic [NumUnits*3-1:0] issue_dup_primary;
  logic [PcWidth-1:0] issue_pc;
  logic [NumUnits-1:0] rf_write_enable;
  logic [NumUnits*RegWidth-1:0] rf_write_addr;
  logic [NumUnits*32-1:0] rf_write_data;
  logic [NumUnits-1:0] pred_write_enable;
  logic [NumUnits*`PG_PRED_IDX_W-1:0] pred_write_index;
  logic [NumUnits-1:0] pred_write_value;
  logic [NumUnits-1:0] acc_write_enable;
  logic [NumUnits*`PG_ACC_IDX_W-1:0] acc_write_index;
  logic [NumUnits*`PG_ACC_W-1:0] acc_write_value;
  logic [NumUnits*`PG_DUP_CHECK_W-1:0] check_value;
  logic [NumUnits*`PG_DUP_MAC_CHECK_W-1:0] mac_check_value;
  logic [NumUnits*`PG_CLASS_W-1:0] issue_class;

  pg_exec #(
      .NUM_UNITS(NumUnits),
      .NUM_REGS (64)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (1'b0),
      .issue_valid        (issue_valid),
      .issue_slot         (issue_slot),
      .issue_imm          (issue_imm),
      .issue_read_a       (issue_read_a),
      .issue_read_b       (issue_read_b),
      .issue_use_a        (issue_use_a),
      .issue_use_b        (issue_use_b),
      .issue_forward_a    ('0),
      .issue_forward_b    ('0),
      .issue_capture      ('0),
      .issue_captured     ('0),
      .issue_capture_slot ('0),
      .issue_dup          (issue_dup),
      .check_value        (check_value),
      .mac_check_value    (mac_check_value),
      .test_mode          (1'b0),
      .test_operand_a     ('0),
      .test_operand_b     ('0),
      .test_acc_load      (1'b0),
      .test_acc_value     ('0),
      .test_observe_select(3'd0),
      .test_observe_valid (),
      .test_observe_value (),
      .pred_state         (),
      .ctrl_read_addr     ('0),
      .ctrl_read_data     (),
      .mem_valid          (),
      .mem_op             (),
      .mem_base           (),
      .mem_offset         (),
      .mem_store_data     (),
      .mem_rd             (),
      .load_valid         (2'b00),
      .load_rd            ('0),
      .load_data          ('0),
      .rf_write_enable    (rf_write_enable),
      .rf_write_addr      (rf_write_addr),
      .rf_write_data      (rf_write_data),
      .rf_write_load      (),
      .pred_write_enable  (pred_write_enable),
      .pred_write_index   (pred_write_index),
      .pred_write_value   (pred_write_value),
      .acc_write_enable   (acc_write_enable),
      .acc_write_index    (acc_write_index),
      .acc_write_value    (acc_write_value),
      .dbg_valid          (1'b0),
      .dbg_write          (1'b0),
      .dbg_space          (2'd0),
      .dbg_index          ('0),
      .dbg_wdata          ('0),
      .dbg_rdata          ()
  );

  for (genvar lane = 0; lane < NumUnits; lane++) begin : g_class
    assign issue_class[lane*`PG_CLASS_W+:`PG_CLASS_W] = issue_slot[lane*32+29+:`PG_CLASS_W];
  end

  logic [4:0] report_pairs;
  logic [4:0] report_mismatches;
  logic report_first_valid;
  logic [PcWidth-1:0] report_first_pc;
  logic [2:0] report_first_primary;
  logic [2:0] report_first_duplicate;
  logic [`PG_DUP_OPERATOR_W-1:0] report_first_operator;
  logic [NumUnits*3-1:0] report_suspect;
  logic [NumUnits*3-1:0] report_participants;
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
      .hold                  (1'b0),
      .rr_dup_valid          (issue_dup),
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
      .NUM_UNITS(NumUnits)
  ) u_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .halt_enable           (1'b1),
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

  task automatic expect_equal(logic [63:0] actual, logic [63:0] expected, string what);
    checks++;
    if (actual !== expected) begin
      failures++;
      $error("%s: got %0h, expected %0h", what, actual, expected);
    end
  endtask

  task automatic clear_packet();
    issue_valid = '0;
    issue_slot = '0;
    issue_imm = '0;
    issue_read_a = '0;
    issue_read_b = '0;
    issue_use_a = '0;
    issue_use_b = '0;
    issue_dup = '0;
    issue_dup_primary = '0;
  endtask

  task automatic put(int unit, slot_t slot, logic [31:0] imm);
    issue_valid[unit] = 1'b1;
    issue_slot[unit*32+:32] = slot;
    issue_imm[unit*32+:32] = imm;
    issue_read_a[unit*RegWidth+:RegWidth] = RegWidth'(f_ra(slot));
    issue_read_b[unit*RegWidth+:RegWidth] = RegWidth'(f_rb(slot));
    issue_use_a[unit] = 1'b1;
    issue_use_b[unit] = 1'b1;
  endtask

  // the duplicate lane carries the primary's fields, with issue_valid clear
  task automatic duplicate(int unit, int primary);
    put(unit, slot_t'(issue_slot[primary*32+:32]), issue_imm[primary*32+:32]);
    issue_valid[unit] = 1'b0;
    issue_dup[unit] = 1'b1;
    issue_dup_primary[unit*3+:3] = 3'(primary);
  endtask

  // State writes seen at the ports. A duplicate issued in RR would write its predicate at the
  // end of EX1 and its register or accumulator and its result path at the end of EX2, which the
  // lanes' duplicate history marks. No hold and no load in this test, so nothing else of that
  // lane is due in those cycles.
  logic [31:0] registers[64];
  int register_writes[64];
  logic [`PG_ACC_W-1:0] accumulators[4];
  logic predicates[8];
  int events;
  int halt_requests;
  int duplicate_slots;
  logic [NumUnits-1:0] duplicate_ex1;
  logic [NumUnits-1:0] duplicate_ex2;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < NumUnits; u++) begin
        if (duplicate_ex1[u]) begin
          expect_equal(64'(pred_write_enable[u]), 64'd0, $sformatf(
                       "predicate write of duplicate lane %0d", u));
        end
        if (duplicate_ex2[u]) begin
          duplicate_slots++;
          expect_equal(64'(rf_write_enable[u]), 64'd0, $sformatf(
                       "register write of duplicate lane %0d", u));
          expect_equal(64'(acc_write_enable[u]), 64'd0, $sformatf(
                       "accumulator write of duplicate lane %0d", u));
          expect_equal(64'(dut.result_wrote[u]), 64'd0, $sformatf(
                       "result path of duplicate lane %0d", u));
        end
        if (rf_write_enable[u]) begin
          registers[rf_write_addr[u*RegWidth+:RegWidth]] = rf_write_data[u*32+:32];
          register_writes[rf_write_addr[u*RegWidth+:RegWidth]]++;
        end
        if (pred_write_enable[u]) begin
          predicates[pred_write_index[u*`PG_PRED_IDX_W+:`PG_PRED_IDX_W]] = pred_write_value[u];
        end
        if (acc_write_enable[u]) begin
          accumulators[acc_write_index[u*`PG_ACC_IDX_W+:`PG_ACC_IDX_W]] =
              acc_write_value[u*`PG_ACC_W+:`PG_ACC_W];
        end
      end
      if (dup_event) events++;
      if (halt_request) halt_requests++;
    end
    duplicate_ex2 <= duplicate_ex1;
    duplicate_ex1 <= issue_dup;
  end

  task automatic next_cycle();
    @(negedge clk);
    clear_packet();
    clear = '0;
  endtask

  task automatic drain();
    repeat (6) next_cycle();
  endtask

  // one bundle, issued at bundle address pc
  task automatic issue(int pc);
    issue_pc = PcWidth'(pc);
    next_cycle();
    drain();
  endtask

  task automatic expect_report(int pairs, int mismatches, string what);
    expect_equal(64'(dup_pairs), 64'(pairs), {what, ": DUP_PAIRS"});
    expect_equal(64'(dup_mismatches), 64'(mismatches), {what, ": DUP_MISMATCHES"});
  endtask

  task automatic expect_record(int pc, int primary, int duplicate_unit, int operator_index,
                               string what);
    expect_equal(64'(dup_record[`PG_DUP_RECORD_VALID]), 64'd1, {what, ": VALID"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_PC]), 64'(pc), {what, ": bundle"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_PRIMARY]), 64'(primary), {what, ": primary"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_DUPLICATE]), 64'(duplicate_unit), {
                 what, ": duplicate"});
    expect_equal(64'(dup_record[`PG_DUP_RECORD_OPERATOR]), 64'(operator_index), {what, ": operator"
                 });
  endtask

  function automatic logic [17:0] operator_bits(int unit, int operator_index);
    return 18'(1) << (unit * 3 + operator_index);
  endfunction

  initial begin
    checks = 0;
    failures = 0;
    events = 0;
    halt_requests = 0;
    duplicate_slots = 0;
    duplicate_ex1 = '0;
    duplicate_ex2 = '0;
    foreach (register_writes[r]) register_writes[r] = 0;
    clear_packet();
    clear = '0;
    issue_pc = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    next_cycle();

    // operands: r1 = 5, r2 = 7, r4 = 0x4000, r6 = 0x7FFF_FFFF
    put(0, enc_movi(1, 5), 32'd5);
    put(1, enc_movi(2, 7), 32'd7);
    put(2, enc_movi(4, 16'h4000), 32'h4000);
    put(3, enc_movi(6, 16'hFFFF), 32'h7FFF_FFFF);
    issue(1);
    expect_report(0, 0, "operands without duplicates");

    // ADD, SSHLI and MAC, each with a duplicate
    put(0, enc_add(3, 1, 2), 32'd0);
    put(1, enc_sshli(7, 4, 17), 32'd0);
    put(2, enc_mac(0, 1, 2, 0), 32'd0);
    duplicate(3, 0);
    duplicate(4, 1);
    duplicate(5, 2);
    issue(2);
    expect_equal(64'(registers[3]), 64'd12, "primary add");
    expect_equal(64'(registers[7]), 64'h7FFF_FFFF, "primary saturating shift");
    expect_equal(64'(accumulators[0]), 64'd35, "primary mac");
    expect_equal(64'(register_writes[3]), 64'd1, "r3 written once");
    expect_equal(64'(register_writes[7]), 64'd1, "r7 written once");
    expect_report(3, 0, "three equal pairs");
    expect_equal(64'(dup_participants), 64'(operator_bits(0, 0) | operator_bits(3, 0
                 ) | operator_bits(1, 1) | operator_bits(4, 1) | operator_bits(2, 2
                 ) | operator_bits(5, 2)), "participants of the three pairs");

    // primaries predicated off on p1, which is clear: nothing is written, and the pairs
    // still compare equal, the mac's with a new product
    put(0, with_pred(enc_add(8, 1, 1), 1, 1'b0), 32'd0);
    put(2, with_pred(enc_mac(1, 1, 1, 0), 1, 1'b0), 32'd0);
    duplicate(3, 0);
    duplicate(5, 2);
    issue(3);
    expect_equal(64'(register_writes[8]), 64'd0, "no write under a false predicate");
    expect_report(5, 0, "pairs of predicated-off primaries");

    // a compare writes its predicate from its primary only
    put(1, enc_cmpi(`PG_COND_EQ, 2, 1, 5), 32'd5);
    duplicate(0, 1);
    issue(4);
    expect_equal(64'(predicates[2]), 64'd1, "compare result");
    expect_report(6, 0, "compare pair");

    // accumulator write, multiply-accumulate past 32 bits and a clamped read-out, each duplicated
    put(0, enc_accwr(3, 6), 32'd0);
    duplicate(1, 0);
    issue(5);
    put(0, enc_mac(3, 4, 4, 0), 32'd0);
    duplicate(4, 0);
    issue(6);
    put(1, enc_accrd(9, 3, 0, 1'b0, 1'b1), 32'd0);
    duplicate(3, 1);
    issue(7);
    expect_equal(64'(accumulators[3]), 64'h00_8FFF_FFFF, "accumulator past 32 bits");
    expect_equal(64'(registers[9]), 64'h7FFF_FFFF, "clamped read-out");
    expect_report(9, 0, "accumulator pairs");
    expect_equal(64'(dup_status), 64'd0, "no mismatch yet");
    expect_equal(64'(dup_record), 64'd0, "no record yet");

    // a stuck bit on the duplicate's alu
    put(0, enc_add(10, 1, 2), 32'd0);
    duplicate(2, 0);
    issue_pc = 10'd20;
    next_cycle();
    force dut.g_unit[2].u_unit.alu_result[4] = 1'b1;
    next_cycle();
    release dut.g_unit[2].u_unit.alu_result[4];
    drain();
    expect_equal(64'(registers[10]), 64'd12, "primary result under a duplicate's fault");
    expect_report(10, 1, "alu fault on the duplicate");
    expect_record(20, 0, 2, `PG_OPERATOR_ALU, "alu fault on the duplicate");
    expect_equal(64'(dup_suspect), 64'(operator_bits(0, 0) | operator_bits(2, 0)),
                 "suspect of the alu pair");
    expect_equal(64'(events), 64'd1, "one event");
    expect_equal(64'(halt_requests), 64'd1, "one halt request");

    // stuck bits on the primary's multiplier and on the duplicate's shifter: the record keeps the
    // first mismatch and the suspect mask gathers both pairs
    put(1, enc_mac(2, 1, 2, 0), 32'd0);
    put(2, enc_shli(11, 1, 3), 32'd0);
    duplicate(5, 1);
    duplicate(3, 2);
    issue_pc = 10'd21;
    next_cycle();
    force dut.g_unit[1].u_unit.mac_product[0] = 1'b0;
    force dut.g_unit[3].u_unit.shift_result[31] = 1'b1;
    next_cycle();
    release dut.g_unit[1].u_unit.mac_product[0];
    release dut.g_unit[3].u_unit.shift_result[31];
    drain();
    expect_equal(64'(accumulators[2]), 64'd34, "faulty primary product accumulated");
    expect_equal(64'(registers[11]), 64'd40, "primary shift");
    expect_report(12, 3, "mac and shift faults");
    expect_record(20, 0, 2, `PG_OPERATOR_ALU, "record kept while MISMATCH is set");
    expect_equal(64'(dup_suspect), 64'(operator_bits(0, 0) | operator_bits(2, 0) | operator_bits(
                 1, 2) | operator_bits(5, 2) | operator_bits(2, 1) | operator_bits(3, 1)),
                 "suspect of three pairs");
    expect_equal(64'(events), 64'd1, "no second event");
    expect_equal(64'(halt_requests), 64'd3, "a halt request with each report");

    // after a clear, a stuck accumulate adder on the duplicate is the new first mismatch
    clear = 3'b001;
    next_cycle();
    put(4, enc_mac(0, 2, 2, 0), 32'd0);
    duplicate(1, 4);
    issue_pc = 10'd22;
    next_cycle();
    @(negedge clk);
    force dut.g_unit[1].u_unit.mac_accumulate[39] = 1'b1;
    next_cycle();
    release dut.g_unit[1].u_unit.mac_accumulate[39];
    drain();
    expect_equal(64'(accumulators[0]), 64'd84, "primary accumulate");
    expect_record(22, 4, 1, `PG_OPERATOR_MAC, "mac fault after a clear");
    expect_equal(64'(events), 64'd2, "event after the clear");

    // the saturation flags take part: a stuck shifter flag and a stuck read-out clamp
    put(0, enc_sshli(12, 4, 17), 32'd0);
    duplicate(2, 0);
    issue_pc = 10'd23;
    next_cycle();
    force dut.g_unit[2].u_unit.shift_saturated = 1'b0;
    next_cycle();
    release dut.g_unit[2].u_unit.shift_saturated;
    drain();
    put(5, enc_accrd(13, 3, 0, 1'b0, 1'b1), 32'd0);
    duplicate(0, 5);
    issue_pc = 10'd24;
    next_cycle();
    @(negedge clk);
    force dut.g_unit[0].u_unit.g_mac.clamped = 1'b0;
    next_cycle();
    release dut.g_unit[0].u_unit.g_mac.clamped;
    drain();
    expect_equal(64'(registers[12]), 64'h7FFF_FFFF, "primary saturating shift");
    expect_equal(64'(registers[13]), 64'h7FFF_FFFF, "primary clamped read-out");
    expect_report(15, 6, "flag faults");
    expect_equal(64'(dup_suspect), 64'(operator_bits(4, 2) | operator_bits(1, 2) | operator_bits(
                 0, 1) | operator_bits(2, 1) | operator_bits(5, 2) | operator_bits(0, 2)),
                 "suspect of the pairs since the clear");

    expect_equal(64'(duplicate_slots), 64'd15, "duplicate lanes watched in EX2");

    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "duplicate pair test failed");
    $finish;
  end

endmodule
