`timescale 1ns / 1ps

module pg_jtag_probe #(
    parameter realtime TCK_HALF = 10ns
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

  // half period of TCK, shortened by tests that scan a lot
  realtime tck_half = TCK_HALF;

  logic tdo_at_rise;
  bit   rise_seen = 0;
  bit   unknown_reported = 0;

  // power-on reset of the TAP
  initial begin
    jtag_tck = 1'b0;
    jtag_tms = 1'b1;
    jtag_tdi = 1'b0;
    jtag_trst_n = 1'b0;
    #(2 * tck_half);
    jtag_trst_n = 1'b1;
  end

  // one TCK period: TMS and TDI set while TCK is low, TDO taken just before the rising edge
  task automatic clock_bit(input bit tms_value, input bit tdi_value, output bit tdo_value);
    jtag_tms = tms_value;
    jtag_tdi = tdi_value;
    #(tck_half);
    if ($isunknown(jtag_tdo) && !unknown_reported) begin
      fail("jtag: tdo unknown at a rising edge of tck");
      unknown_reported = 1;
    end
    tdo_value = (jtag_tdo === 1'b1);
    jtag_tck = 1'b1;
    #(tck_half);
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
    #(2 * tck_half);
    jtag_trst_n = 1'b1;
    #(tck_half);
    clock_tms(1'b0);
  endtask

  task automatic pulse_trst();
    jtag_trst_n = 1'b0;
    #(2 * tck_half);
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
