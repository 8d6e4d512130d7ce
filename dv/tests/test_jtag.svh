  localparam bit [31:0] JTAG_IDCODE = 32'h1504_7001;
  localparam bit [3:0] IR_IDCODE = 4'b0001;
  localparam bit [3:0] IR_BYPASS = 4'b1111;
  localparam bit [3:0] IR_UNKNOWN = 4'b0101;
  localparam bit [3:0] IR_CAPTURE = 4'b0001;

  task automatic expect_idcode(string after);
    bit [63:0] out;
    u_jtag.shift_dr(64'h0, 32, out);
    check(out[31:0] == JTAG_IDCODE, $sformatf("IDCODE after %s: 0x%08h, expected 0x%08h", after, out[31:0], JTAG_IDCODE));
  endtask

  task automatic expect_bypass(string what);
    bit [63:0] out;
    bit [63:0] pattern;
    pattern = 64'h00A5_C3F0_1E69_96E1;
    u_jtag.shift_dr(pattern, 40, out);
    check(out[0] == 1'b0 && out[39:1] == pattern[38:0],
          $sformatf("%s: 40 bits out 0x%010h for 0x%010h in, expected one bit of delay after a captured 0", what,
                    out[39:0], pattern[39:0]));
  endtask

  task automatic expect_tdo_low(string where);
    #1;
    check(jtag_tdo === 1'b0, $sformatf("jtag_tdo is %b in %s, expected low outside the shift states", jtag_tdo, where));
  endtask

  task automatic test_jtag();
    bit [3:0] captured;
    bit [63:0] out;
    boot_auto <= 1'b0;
    reset_cluster();

    u_jtag.reset_by_trst();
    expect_tdo_low("Run-Test/Idle");
    expect_idcode("jtag_trst_n");
    u_jtag.reset_by_tms();
    expect_idcode("five TMS cycles");

    u_jtag.shift_ir(IR_IDCODE, captured);
    check(captured == IR_CAPTURE, $sformatf("Capture-IR gave %04b, expected %04b", captured, IR_CAPTURE));
    expect_tdo_low("Run-Test/Idle after Update-IR");
    u_jtag.shift_dr(64'hFEDC_BA98_7654_3210, 64, out);
    check(out[31:0] == JTAG_IDCODE && out[63:32] == 32'h7654_3210,
          $sformatf("64 bits through IDCODE gave 0x%016h", out));

    u_jtag.shift_ir(IR_BYPASS, captured);
    check(captured == IR_CAPTURE, $sformatf("Capture-IR gave %04b, expected %04b", captured, IR_CAPTURE));
    expect_bypass("BYPASS");
    u_jtag.shift_ir(IR_UNKNOWN, captured);
    expect_bypass("an unknown instruction");

    // the main reset leaves the TAP as it was
    u_jtag.shift_ir(IR_BYPASS, captured);
    reset_cluster(12);
    expect_bypass("BYPASS across a main reset");
    u_jtag.reset_by_trst();
    expect_idcode("a second jtag_trst_n");
  endtask
