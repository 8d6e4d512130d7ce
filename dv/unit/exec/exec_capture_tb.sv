`include "pg_defs.vh"

// Capture network of a split bundle: a delayed operation must see the register and predicate
// values of its bundle's first issue cycle, taken from the producer registers and not from the
// faultable path and mux nets, and its operands must pass its own read-port muxes.
module exec_capture_tb;

  localparam int NumUnits = 6;
  localparam int ForwardWidth = 2 * NumUnits;
  localparam int RegWidth = `PG_REG_IDX_W;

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
  logic [NumUnits*ForwardWidth-1:0] issue_forward_a;
  logic [NumUnits*ForwardWidth-1:0] issue_forward_b;
  logic [NumUnits-1:0] issue_capture;
  logic [NumUnits-1:0] issue_captured;
  logic [NumUnits*3-1:0] issue_capture_slot;
  logic [NumUnits-1:0] rf_write_enable;
  logic [NumUnits*RegWidth-1:0] rf_write_addr;
  logic [NumUnits*32-1:0] rf_write_data;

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
      .issue_forward_a    (issue_forward_a),
      .issue_forward_b    (issue_forward_b),
      .issue_capture      (issue_capture),
      .issue_captured     (issue_captured),
      .issue_capture_slot (issue_capture_slot),
      .issue_dup          ('0),
      .check_value        (),
      .mac_check_value    (),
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
      .pred_write_enable  (),
      .pred_write_index   (),
      .pred_write_value   (),
      .acc_write_enable   (),
      .acc_write_index    (),
      .acc_write_value    ()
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

  // slot encodings
  function automatic logic [31:0] alu(int op, int rd, int ra, int rb, int fn);
    return {3'(`PG_CLASS_ALU), 3'(op), 1'b0, 3'd0, 6'(rd), 6'(ra), 6'(rb), 4'(fn)};
  endfunction

  function automatic logic [31:0] predicated(logic [31:0] slot, int pred, bit sense);
    slot[`PG_F_PRED]   = 3'(pred);
    slot[`PG_F_PSENSE] = sense;
    return slot;
  endfunction

  function automatic logic [31:0] cmpi_eq(int pd, int ra);
    logic [31:0] slot;
    slot = alu(`PG_ALU_CMPI, 0, ra, 0, 0);
    slot[`PG_F_COND] = `PG_COND_EQ;
    slot[`PG_F_PD] = 3'(pd);
    return slot;
  endfunction

  task automatic clear_packet();
    issue_valid = '0;
    issue_slot = '0;
    issue_imm = '0;
    issue_read_a = '0;
    issue_read_b = '0;
    issue_use_a = '0;
    issue_use_b = '0;
    issue_forward_a = '0;
    issue_forward_b = '0;
    issue_capture = '0;
    issue_captured = '0;
    issue_capture_slot = '0;
  endtask

  task automatic put(int unit, logic [31:0] slot, logic [31:0] imm, int ra, int rb);
    issue_valid[unit] = 1'b1;
    issue_slot[unit*32+:32] = slot;
    issue_imm[unit*32+:32] = imm;
    issue_read_a[unit*RegWidth+:RegWidth] = RegWidth'(ra);
    issue_read_b[unit*RegWidth+:RegWidth] = RegWidth'(rb);
    issue_use_a[unit] = 1'b1;
    issue_use_b[unit] = 1'b1;
  endtask

  // forward select of one operand: producer p over path q (0 result, 1 write-back)
  task automatic forward(int unit, int operand, int producer, int path);
    if (operand == 0) issue_forward_a[unit*ForwardWidth+path*NumUnits+producer] = 1'b1;
    else issue_forward_b[unit*ForwardWidth+path*NumUnits+producer] = 1'b1;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    clear_packet();
  endtask

  // register writes seen on the write ports
  logic [31:0] written[64];
  int write_count[64];

  always @(posedge clk) begin
    for (int u = 0; u < NumUnits; u++) begin
      if (rf_write_enable[u]) begin
        written[rf_write_addr[u*RegWidth+:RegWidth]] = rf_write_data[u*32+:32];
        write_count[rf_write_addr[u*RegWidth+:RegWidth]]++;
      end
    end
  end

  // Producers r10 and r11 on units 0 and 1, then a bundle whose slot 2 (r12 = r10 + r11) is
  // delayed while slot 0 rewrites r10 and slot 1 clears p1, and the delayed operation runs on
  // unit 3 one or two cycles later, predicated on p1.
  task automatic split_case(string name, int delay, bit fault_capture_nets,
                            bit fault_executing_mux);
    for (int r = 0; r < 64; r++) write_count[r] = 0;
    next_cycle();
    put(0, alu(`PG_ALU_MOVI, 10, 0, 0, 0), 32'h1111_0000, 0, 0);
    put(1, alu(`PG_ALU_MOVI, 11, 0, 0, 0), 32'h0000_2222, 0, 0);
    put(2, alu(`PG_ALU_MOVI, 13, 0, 0, 0), 32'd7, 0, 0);
    next_cycle();
    put(2, alu(`PG_ALU_RR, 20, 13, 13, `PG_FN_MOV), 0, 13, 13);
    forward(2, 0, 2, 0);
    put(4, cmpi_eq(1, 13), 32'd7, 13, 0);
    forward(4, 0, 2, 0);
    next_cycle();

    // first issue cycle of the split bundle
    put(0, alu(`PG_ALU_MOVI, 10, 0, 0, 0), 32'h9999_9999, 0, 0);
    put(1, cmpi_eq(1, 13), 32'd8, 13, 0);
    forward(1, 0, 2, 1);
    put(2, predicated(alu(`PG_ALU_RR, 12, 10, 11, `PG_FN_ADD), 1, 1'b0), 0, 10, 11);
    issue_valid[2]   = 1'b0;
    issue_capture[2] = 1'b1;
    forward(2, 0, 0, 1);
    forward(2, 1, 1, 1);
    next_cycle();
    if (fault_capture_nets) begin
      force dut.g_unit[2].g_operand[0].g_producer[0].writeback_path = 32'hDEAD_BEEF;
      force dut.g_unit[2].operand_b_mux = 32'hBAD0_BAD0;
    end
    for (int wait_cycle = 1; wait_cycle < delay; wait_cycle++) next_cycle();

    // later issue cycle: unit 3 takes slot 2's operands from the capture registers
    put(3, predicated(alu(`PG_ALU_RR, 12, 10, 11, `PG_FN_ADD), 1, 1'b0), 0, 10, 11);
    issue_captured[3] = 1'b1;
    issue_capture_slot[3*3+:3] = 3'd2;
    next_cycle();
    if (fault_capture_nets) begin
      release dut.g_unit[2].g_operand[0].g_producer[0].writeback_path;
      release dut.g_unit[2].operand_b_mux;
    end
    if (fault_executing_mux) force dut.g_unit[3].operand_a_mux[0] = 1'b1;
    repeat (4) next_cycle();
    if (fault_executing_mux) release dut.g_unit[3].operand_a_mux[0];

    expect_equal(written[10], 32'h9999_9999, {name, ": younger r10"});
    expect_equal(write_count[12], 1, {name, ": delayed operation wrote once"});
    expect_equal(written[12], fault_executing_mux ? 32'h1111_2223 : 32'h1111_2222, {
                 name, ": delayed r12 from the captured operands"});
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    clear_packet();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    split_case("next cycle", 1, 1'b0, 1'b0);
    split_case("two cycles later", 2, 1'b0, 1'b0);
    split_case("faulty nets of the capturing lane", 1, 1'b1, 1'b0);
    split_case("faulty mux of the executing unit", 1, 1'b0, 1'b1);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "capture test failed");
    $finish;
  end

endmodule
