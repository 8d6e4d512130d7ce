  localparam bit [3:0] IR_DEBUG = 4'b1000;
  localparam int DEBUG_DR_LENGTH = 68;
  localparam bit [1:0] DEBUG_OK = 2'd0;
  localparam bit [1:0] DEBUG_ERROR = 2'd1;
  localparam bit [1:0] DEBUG_BUSY = 2'd3;
  localparam int DEBUG_POLL_LIMIT = 200;

  typedef struct packed {
    bit [3:0]  op;
    bit [21:0] zero;
    bit [7:0]  halted;
    bit [1:0]  status;
    bit [31:0] result;
  } debug_capture_t;

  // one scan of the 68-bit debug register from Run-Test/Idle, back to Run-Test/Idle
  task automatic debug_scan(bit [3:0] op, bit [31:0] addr, bit [31:0] data, output debug_capture_t captured);
    bit [DEBUG_DR_LENGTH-1:0] shifted_in;
    bit [DEBUG_DR_LENGTH-1:0] shifted_out;
    bit bit_out;
    shifted_in = {op, addr, data};
    u_jtag.clock_tms(1'b1);
    u_jtag.clock_tms(1'b0);
    u_jtag.clock_tms(1'b0);
    for (int index = 0; index < DEBUG_DR_LENGTH; index++) begin
      u_jtag.clock_bit(index == DEBUG_DR_LENGTH - 1, shifted_in[index], bit_out);
      shifted_out[index] = bit_out;
    end
    u_jtag.clock_tms(1'b1);
    u_jtag.clock_tms(1'b0);
    captured = debug_capture_t'(shifted_out);
  endtask

  // a command is repeated until a capture reports the module free, then NOPs read its result
  task automatic debug_command(bit [3:0] op, bit [31:0] addr, bit [31:0] data, output debug_capture_t result,
                               input string what);
    debug_capture_t captured;
    int polls;
    polls = 0;
    do begin
      debug_scan(op, addr, data, captured);
      polls++;
    end while (captured.status == DEBUG_BUSY && polls < DEBUG_POLL_LIMIT);
    check(captured.status != DEBUG_BUSY, $sformatf("%s: debug module busy before the command", what));
    polls = 0;
    do begin
      debug_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, result);
      polls++;
    end while (result.status == DEBUG_BUSY && polls < DEBUG_POLL_LIMIT);
    check(result.status != DEBUG_BUSY, $sformatf("%s: still busy after %0d scans", what, polls));
    check(result.op == op, $sformatf("%s: capture shows OP %0d, expected %0d", what, result.op, op));
    check(result.zero == '0, $sformatf("%s: capture bits [63:42] are 0x%06h, expected zero", what, result.zero));
  endtask

  task automatic debug_expect(bit [3:0] op, bit [31:0] addr, bit [31:0] data, bit [1:0] status, bit [31:0] expected,
                              string what);
    debug_capture_t result;
    debug_command(op, addr, data, result, what);
    check(result.status == status, $sformatf("%s: STATUS %0d, expected %0d", what, result.status, status));
    if (status == DEBUG_OK)
      check(result.result == expected, $sformatf("%s: RESULT 0x%08h, expected 0x%08h", what, result.result, expected));
  endtask

  // bring-up of the debug register: status, memory access, errors, breakpoint registers and rst_n
  task automatic test_debug_bringup();
    bit [3:0] captured_ir;
    bit [31:0] state_value;
    bit [31:0] dtcm_addr;
    bit [31:0] window_value;
    bit [1:0] resp;
    bit [7:0] halted_expected;
    debug_capture_t captured;
    boot_auto <= 1'b0;
    reset_cluster();
    u_jtag.reset_by_trst();
    u_jtag.shift_ir(IR_DEBUG, captured_ir);

    // first capture after jtag_trst_n: no command has completed
    debug_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
    check(captured.status == DEBUG_OK && captured.op == 4'd0 && captured.result == 32'h0,
          $sformatf("first capture: OP %0d STATUS %0d RESULT 0x%08h, expected 0, OK, 0", captured.op,
                    captured.status, captured.result));
    halted_expected = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      reg_read(core_reg(core, `PG_CORE_STATE), state_value);
      halted_expected[core] = state_value[5];
    end
    check(captured.halted == halted_expected, $sformatf("HALTED %08b, STATE registers give %08b", captured.halted,
                                                        halted_expected));

    // STATUS of the last core against its STATE register
    reg_read(core_reg(NUM_CORES - 1, `PG_CORE_STATE), state_value);
    begin
      debug_capture_t result;
      debug_command(`PG_DBG_OP_STATUS, 32'(NUM_CORES - 1) << 16, 32'h0, result, "STATUS");
      check(result.status == DEBUG_OK, $sformatf("STATUS: STATUS %0d, expected OK", result.status));
      check(result.result[19:16] == state_value[3:0] && result.result[20] == state_value[4] &&
                result.result[21] == state_value[5],
            $sformatf("STATUS result 0x%08h, STATE register 0x%08h", result.result, state_value));
    end

    // memory access through the crossbar: a data TCM word and external memory
    dtcm_addr = 32'h1000_0000 + 32'(NUM_CORES - 1) * 32'h0010_0000 + 32'h0000_0124;
    debug_expect(`PG_DBG_OP_MEM_WRITE, dtcm_addr, 32'hC0DE_5A17, DEBUG_OK, 32'h0, "MEM_WRITE to a data TCM");
    debug_expect(`PG_DBG_OP_MEM_READ, dtcm_addr, 32'h0, DEBUG_OK, 32'hC0DE_5A17, "MEM_READ of a data TCM");
    window_read(dtcm_addr, window_value, resp);
    check(resp == 2'b00 && window_value == 32'hC0DE_5A17,
          $sformatf("host window read of the debug write: 0x%08h answer %0d", window_value, resp));
    debug_expect(`PG_DBG_OP_MEM_READ, dtcm_addr | 32'h3, 32'h0, DEBUG_OK, 32'hC0DE_5A17,
                 "MEM_READ with address bits [1:0] set");
    ext_write32(32'h4000_2008, 32'h1357_9BDF);
    debug_expect(`PG_DBG_OP_MEM_READ, 32'h4000_2008, 32'h0, DEBUG_OK, 32'h1357_9BDF, "MEM_READ of external memory");
    debug_expect(`PG_DBG_OP_MEM_WRITE, 32'h4000_200C, 32'h2468_ACE0, DEBUG_OK, 32'h0, "MEM_WRITE to external memory");
    check(u_mem.read32(32'h4000_200C) == 32'h2468_ACE0,
          $sformatf("external word after MEM_WRITE: 0x%08h", u_mem.read32(32'h4000_200C)));
    check(u_mem.read32(32'h4000_2008) == 32'h1357_9BDF, "MEM_WRITE changed a neighbouring external word");

    // errors
    debug_expect(`PG_DBG_OP_MEM_READ, 32'h0000_0010, 32'h0, DEBUG_ERROR, 32'h0, "MEM_READ of the own data TCM window");
    debug_expect(4'd11, 32'h0, 32'h0, DEBUG_ERROR, 32'h0, "OP 11");
    debug_expect(4'd15, 32'h0, 32'h0, DEBUG_ERROR, 32'h0, "OP 15");
    if (NUM_CORES < 8)
      debug_expect(`PG_DBG_OP_STATUS, 32'(NUM_CORES) << 16, 32'h0, DEBUG_ERROR, 32'h0, "STATUS of a missing core");

    // breakpoint registers keep what BP_WRITE wrote, and rst_n clears them
    debug_expect(`PG_DBG_OP_BP_WRITE, (32'(NUM_CORES - 1) << 16) | 32'd2, 32'hFFFF_FD55, DEBUG_OK, 32'h0, "BP_WRITE");
    debug_expect(`PG_DBG_OP_BP_READ, (32'(NUM_CORES - 1) << 16) | 32'd2, 32'h0, DEBUG_OK, 32'h8000_0155, "BP_READ");
    debug_expect(`PG_DBG_OP_BP_READ, (32'(NUM_CORES - 1) << 16) | 32'd1, 32'h0, DEBUG_OK, 32'h0,
                 "BP_READ of another breakpoint");

    // BUSY while rst_n is asserted, then free again
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    debug_scan(`PG_DBG_OP_NOP, 32'h0, 32'h0, captured);
    check(captured.status == DEBUG_BUSY && captured.result == 32'h0,
          $sformatf("capture during rst_n: STATUS %0d RESULT 0x%08h, expected BUSY and zero", captured.status,
                    captured.result));
    reset_cluster();
    debug_expect(`PG_DBG_OP_BP_READ, (32'(NUM_CORES - 1) << 16) | 32'd2, 32'h0, DEBUG_OK, 32'h0,
                 "BP_READ after rst_n");
    debug_expect(`PG_DBG_OP_MEM_READ, dtcm_addr, 32'h0, DEBUG_OK, 32'h0, "MEM_READ after rst_n");

    finish_test();
  endtask
