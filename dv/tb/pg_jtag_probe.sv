`timescale 1ns / 1ps

module pg_jtag_probe #(
    // the fastest TCK of the specification, a 10 ns period
    parameter realtime TCK_HALF = 5ns
) (
    output logic jtag_tck,
    output logic jtag_tms,
    output logic jtag_tdi,
    output logic jtag_trst_n,
    input  logic jtag_tdo
);
  import pg_tb_pkg::*;

  localparam bit [3:0] IR_IDCODE = 4'b0001;
  localparam bit [3:0] IR_BYPASS = 4'b1111;
  localparam int IR_LENGTH = 4;

  // half period of TCK, shortened by tests that scan a lot. A run that fixes the TCK rate
  // (+TCK_PERIOD_NS, or a run name ending in _fasttck or _slowtck) overrides what tests set
  realtime tck_half = TCK_HALF;
  realtime fixed_half = 0ns;

  function automatic realtime half();
    return (fixed_half > 0ns) ? fixed_half : tck_half;
  endfunction

  // how many times slower than the fastest TCK the probe runs
  function automatic int rate_scale();
    return (half() > 5ns) ? int'(half() / 5ns) : 1;
  endfunction

  function automatic void fix_period(int period_ns);
    fixed_half = period_ns * 0.5ns;
  endfunction

  logic tdo_at_rise;
  bit   rise_seen = 0;
  bit   unknown_reported = 0;

  // power-on reset of the TAP
  initial begin
    int period_ns;
    if ($value$plusargs("TCK_PERIOD_NS=%d", period_ns)) fix_period(period_ns);
    jtag_tck = 1'b0;
    jtag_tms = 1'b1;
    jtag_tdi = 1'b0;
    jtag_trst_n = 1'b0;
    #(2 * half());
    jtag_trst_n = 1'b1;
  end

  // one TCK period: TMS and TDI set while TCK is low, TDO taken just before the rising edge
  task automatic clock_bit(input bit tms_value, input bit tdi_value, output bit tdo_value);
    jtag_tms = tms_value;
    jtag_tdi = tdi_value;
    #(half());
    if ($isunknown(jtag_tdo) && !unknown_reported) begin
      fail("jtag: tdo unknown at a rising edge of tck");
      unknown_reported = 1;
    end
    tdo_value = (jtag_tdo === 1'b1);
    jtag_tck = 1'b1;
    #(half());
    jtag_tck = 1'b0;
  endtask

  task automatic clock_tms(input bit tms_value);
    bit ignored;
    clock_bit(tms_value, 1'b0, ignored);
  endtask

  // both end in Run-Test/Idle
  task automatic reset_by_tms();
    repeat (5) clock_tms(1'b1);
    clock_tms(1'b0);
  endtask

  task automatic reset_by_trst();
    jtag_trst_n = 1'b0;
    #(2 * half());
    jtag_trst_n = 1'b1;
    #(half());
    clock_tms(1'b0);
  endtask

  task automatic pulse_trst();
    jtag_trst_n = 1'b0;
    #(2 * half());
    jtag_trst_n = 1'b1;
  endtask

  // shift n bits, LSB first; the last bit leaves the shift state
  task automatic shift_bits(input bit [63:0] data_in, input int length, output bit [63:0] data_out);
    bit bit_out;
    data_out = '0;
    for (int index = 0; index < length; index++) begin
      clock_bit(index == length - 1, data_in[index], bit_out);
      data_out[index] = bit_out;
    end
  endtask

  // from Run-Test/Idle, back to Run-Test/Idle
  task automatic shift_ir(input bit [IR_LENGTH-1:0] instruction, output bit [IR_LENGTH-1:0] captured);
    bit [63:0] data_out;
    clock_tms(1'b1);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    shift_bits(64'(instruction), IR_LENGTH, data_out);
    clock_tms(1'b1);
    clock_tms(1'b0);
    captured = data_out[IR_LENGTH-1:0];
  endtask

  task automatic shift_dr(input bit [63:0] data_in, input int length, output bit [63:0] data_out);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    shift_bits(data_in, length, data_out);
    clock_tms(1'b1);
    clock_tms(1'b0);
  endtask

  // a data register longer than 64 bits, as the debug access register
  task automatic shift_dr_wide(input bit [127:0] data_in, input int length, output bit [127:0] data_out);
    bit bit_out;
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    data_out = '0;
    for (int index = 0; index < length; index++) begin
      clock_bit(index == length - 1, data_in[index], bit_out);
      data_out[index] = bit_out;
    end
    clock_tms(1'b1);
    clock_tms(1'b0);
  endtask

  // enter Shift-DR and shift part of the register without leaving the state
  task automatic shift_dr_partial(input bit [63:0] data_in, input int length, output bit [63:0] data_out);
    bit bit_out;
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    data_out = '0;
    for (int index = 0; index < length; index++) begin
      clock_bit(1'b0, data_in[index], bit_out);
      data_out[index] = bit_out;
    end
  endtask

  // remote_bitbang server in C
  import "DPI-C" function int pg_rbb_listen(input int port, input string settings_path, input string settings_text);
  import "DPI-C" function int pg_rbb_poll();
  import "DPI-C" function int pg_rbb_send(input int value);
  import "DPI-C" function int pg_rbb_idle_ms();
  import "DPI-C" function void pg_rbb_close();

  localparam int RBB_NONE = -1;
  localparam int RBB_CLOSED = -2;

  // the pins follow OpenOCD's remote_bitbang commands instead of the tasks above. Every
  // write and reset is held for half a TCK period, and while no command waits the
  // simulation runs on in steps of the same length, so the clk domain never stalls
  task automatic serve_remote(input int port, input string settings_path, input string settings_text,
                              input int idle_limit_ms, output bit quit_seen);
    int command;
    int bound;
    bit [1:0] reset_code;
    bit srst_reported;
    quit_seen = 0;
    srst_reported = 0;
    bound = pg_rbb_listen(port, settings_path, settings_text);
    if (bound < 0) begin
      fail($sformatf("remote_bitbang: cannot listen on port %0d", port));
      return;
    end
    note($sformatf("remote_bitbang: listening on port %0d", bound));

    forever begin
      command = pg_rbb_poll();
      if (command == RBB_NONE) begin
        if (pg_rbb_idle_ms() > idle_limit_ms) begin
          fail($sformatf("remote_bitbang: no command for %0d ms", idle_limit_ms));
          break;
        end
        #(TCK_HALF);
      end else if (command == RBB_CLOSED) begin
        fail("remote_bitbang: connection closed without a quit command");
        break;
      end else if (command >= "0" && command <= "7") begin
        jtag_tck = command[2];
        jtag_tms = command[1];
        jtag_tdi = command[0];
        #(TCK_HALF);
      end else if (command >= "r" && command <= "u") begin
        // r, s, t, u: bit 1 of the offset is TRST, bit 0 SRST, both asserted high
        reset_code = command - "r";
        jtag_trst_n = !reset_code[1];
        if (reset_code[0] && !srst_reported) begin
          note("remote_bitbang: system reset requested, the testbench has none to drive");
          srst_reported = 1;
        end
        #(TCK_HALF);
      end else if (command == "R") begin
        if ($isunknown(jtag_tdo) && !unknown_reported) begin
          fail("jtag: tdo unknown at a remote read");
          unknown_reported = 1;
        end
        if (pg_rbb_send(jtag_tdo === 1'b1) != 0) begin
          fail("remote_bitbang: read answer not sent");
          break;
        end
      end else if (command == "Q") begin
        quit_seen = 1;
        break;
      end else if (command != "B" && command != "b") begin
        fail($sformatf("remote_bitbang: unknown command 0x%02h", command));
        break;
      end
    end
    pg_rbb_close();
  endtask

  // tdo changes on the falling edge only
  always @(posedge jtag_tck) begin
    tdo_at_rise = jtag_tdo;
    rise_seen = 1;
  end

  always @(negedge jtag_tck) begin
    if (rise_seen && jtag_trst_n === 1'b1 && jtag_tdo !== tdo_at_rise)
      fail("jtag: tdo changed while tck was high");
  end

endmodule
