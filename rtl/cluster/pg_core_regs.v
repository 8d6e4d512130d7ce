`include "pg_defs.vh"

module pg_core_regs #(
    parameter NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [          11:0] access_beat,
    input  wire                  write_enable,
    input  wire [`PG_BUS_DW-1:0] write_data,
    input  wire [`PG_BUS_SW-1:0] write_strobe,
    output reg  [`PG_BUS_DW-1:0] read_data,

    output wire [            NUM_CORES-1:0] core_start_request,
    output wire [            NUM_CORES-1:0] core_halt_request,
    output wire [   NUM_CORES*`PG_PC_W-1:0] core_entry,
    output wire [   NUM_CORES*`PG_PC_W-1:0] core_vbase,
    input  wire [            NUM_CORES-1:0] entry_write,
    input  wire [   NUM_CORES*`PG_PC_W-1:0] entry_value,
    input  wire [NUM_CORES*`PG_STATE_W-1:0] core_state,
    input  wire [            NUM_CORES-1:0] core_running,
    input  wire [            NUM_CORES-1:0] core_halted,
    input  wire [   NUM_CORES*`PG_PC_W-1:0] core_epc,
    input  wire [          NUM_CORES*4-1:0] core_cause,
    input  wire [         NUM_CORES*32-1:0] perf_cycles,
    input  wire [         NUM_CORES*32-1:0] perf_bundles,
    input  wire [         NUM_CORES*32-1:0] perf_interlock,
    input  wire [         NUM_CORES*32-1:0] perf_hold_bank,
    input  wire [         NUM_CORES*32-1:0] perf_hold_merge,
    input  wire [         NUM_CORES*32-1:0] perf_hold_remote,
    input  wire [         NUM_CORES*32-1:0] perf_hold_ext,
    input  wire [         NUM_CORES*32-1:0] ecc_count,
    input  wire [         NUM_CORES*16-1:0] ecc_addr,
    input  wire [            NUM_CORES-1:0] ecc_uncorrectable,
    input  wire [            NUM_CORES-1:0] bus_error,

    output wire [NUM_CORES*`PG_BUS_AW-1:0] xfer_descriptor,
    output wire [           NUM_CORES-1:0] xfer_start,
    input  wire [           NUM_CORES-1:0] xfer_busy,
    input  wire [           NUM_CORES-1:0] xfer_done,
    input  wire [           NUM_CORES-1:0] xfer_error,
    input  wire [           NUM_CORES-1:0] xfer_status_aborted,
    input  wire [         NUM_CORES*2-1:0] xfer_code,
    input  wire [NUM_CORES*`PG_BUS_AW-1:0] xfer_error_address
);

  localparam WORD_W = 32;
  localparam BEAT_W = 12;
  localparam CORE_WORDS = 16;
  localparam [`PG_PC_W-1:0] VBASE_RESET = 10'h3C0;

  reg  [          NUM_CORES-1:0] core_start_reg;
  reg  [          NUM_CORES-1:0] core_halt_reg;
  reg  [           `PG_PC_W-1:0] entry_reg      [0:NUM_CORES-1];
  reg  [           `PG_PC_W-1:0] vbase_reg      [0:NUM_CORES-1];
  reg  [                    1:0] ecc_status_reg [0:NUM_CORES-1];
  reg  [                    1:0] run_flags_reg  [0:NUM_CORES-1];
  reg  [             WORD_W-1:0] descriptor_reg [0:NUM_CORES-1];
  reg  [          NUM_CORES-1:0] xfer_start_reg;

  wire [8*CORE_WORDS*WORD_W-1:0] core_view;
  wire [         8*4*WORD_W-1:0] xfer_view;
  wire                           unused_inputs;

  function [`PG_PC_W-1:0] merge_pc;
    input [`PG_PC_W-1:0] old_value;
    input [`PG_PC_W-1:0] new_value;
    input [1:0] strobe;
    begin
      merge_pc = {
        strobe[1] ? new_value[`PG_PC_W-1:8] : old_value[`PG_PC_W-1:8],
        strobe[0] ? new_value[7:0] : old_value[7:0]
      };
    end
  endfunction

  function [WORD_W-1:0] merge_word;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [3:0] strobe;
    reg [WORD_W-1:0] mask;
    begin
      mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      merge_word = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  genvar gk;
  generate
    for (gk = 0; gk < 8; gk = gk + 1) begin : g_absent
      if (gk >= NUM_CORES) begin : g_zero
        assign core_view[gk*CORE_WORDS*WORD_W+:CORE_WORDS*WORD_W] = {(CORE_WORDS * WORD_W) {1'b0}};
        assign xfer_view[gk*4*WORD_W+:4*WORD_W] = {(4 * WORD_W) {1'b0}};
      end
    end

    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_core
      // the coordinator registers its state code from the same flags, so STATE delays them
      // by one cycle to change all its fields at once
      always @(posedge clk) begin
        if (!rst_n) begin
          run_flags_reg[gk] <= 2'b00;
        end else begin
          run_flags_reg[gk] <= {core_halted[gk], core_running[gk]};
        end
      end

      localparam [BEAT_W-1:0] CORE_BEAT = 12'h040 + 4 * gk;
      localparam [BEAT_W-1:0] CORE_ECC_BEAT = 12'h043 + 4 * gk;
      localparam [BEAT_W-1:0] XFER_BEAT = 12'h080 + 2 * gk;

      assign core_view[gk*CORE_WORDS*WORD_W+:CORE_WORDS*WORD_W] = {
        {30'd0, ecc_status_reg[gk]},
        {16'd0, ecc_addr[16*gk+:16]},
        ecc_count[32*gk+:32],
        perf_hold_ext[32*gk+:32],
        perf_hold_remote[32*gk+:32],
        perf_hold_merge[32*gk+:32],
        perf_hold_bank[32*gk+:32],
        perf_interlock[32*gk+:32],
        perf_bundles[32*gk+:32],
        perf_cycles[32*gk+:32],
        {28'd0, core_cause[4*gk+:4]},
        {22'd0, core_epc[`PG_PC_W*gk+:`PG_PC_W]},
        {22'd0, vbase_reg[gk]},
        {22'd0, entry_reg[gk]},
        {26'd0, run_flags_reg[gk], core_state[`PG_STATE_W*gk+:`PG_STATE_W]},
        32'd0
      };

      assign xfer_view[gk*4*WORD_W+:4*WORD_W] = {
        xfer_error_address[`PG_BUS_AW*gk+:`PG_BUS_AW],
        {
          26'd0,
          xfer_code[2*gk+:2],
          xfer_status_aborted[gk],
          xfer_error[gk],
          xfer_done[gk],
          xfer_busy[gk]
        },
        32'd0,
        descriptor_reg[gk]
      };

      always @(posedge clk) begin
        if (!rst_n) begin
          core_start_reg[gk] <= 1'b0;
          core_halt_reg[gk]  <= 1'b0;
          entry_reg[gk]      <= {`PG_PC_W{1'b0}};
          vbase_reg[gk]      <= VBASE_RESET;
        end else begin
          if (write_enable && (access_beat == CORE_BEAT)) begin
            core_start_reg[gk] <= write_data[0] && write_strobe[0];
            core_halt_reg[gk] <= write_data[1] && write_strobe[0];
            entry_reg[gk] <= merge_pc(entry_reg[gk], write_data[64+:`PG_PC_W], write_strobe[9:8]);
            vbase_reg[gk] <= merge_pc(vbase_reg[gk], write_data[96+:`PG_PC_W], write_strobe[13:12]);
          end else begin
            core_start_reg[gk] <= 1'b0;
            core_halt_reg[gk]  <= 1'b0;
          end

          // the coordinator's release value wins over a host write in the same cycle
          if (entry_write[gk]) begin
            entry_reg[gk] <= entry_value[`PG_PC_W*gk+:`PG_PC_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          ecc_status_reg[gk] <= 2'b00;
        end else if (write_enable && (access_beat == CORE_ECC_BEAT) && write_strobe[12]) begin
          ecc_status_reg[gk] <= (ecc_status_reg[gk] & ~write_data[97:96]) |
              {bus_error[gk], ecc_uncorrectable[gk]};
        end else begin
          ecc_status_reg[gk] <= ecc_status_reg[gk] | {bus_error[gk], ecc_uncorrectable[gk]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          descriptor_reg[gk] <= {WORD_W{1'b0}};
          xfer_start_reg[gk] <= 1'b0;
        end else if (write_enable && (access_beat == XFER_BEAT)) begin
          descriptor_reg[gk] <= merge_word(descriptor_reg[gk], write_data[31:0], write_strobe[3:0]);
          xfer_start_reg[gk] <= write_data[32] && write_strobe[4];
        end else begin
          xfer_start_reg[gk] <= 1'b0;
        end
      end

      assign core_entry[`PG_PC_W*gk+:`PG_PC_W] = entry_reg[gk];
      assign core_vbase[`PG_PC_W*gk+:`PG_PC_W] = vbase_reg[gk];
      assign xfer_descriptor[`PG_BUS_AW*gk+:`PG_BUS_AW] = descriptor_reg[gk];
    end
  endgenerate

  // core blocks at beats 0x040 to 0x05F, transfer blocks at the even beats from 0x080
  always @(*) begin
    read_data = {`PG_BUS_DW{1'b0}};
    if (access_beat[BEAT_W-1:5] == 7'h02) begin
      read_data = core_view[`PG_BUS_DW*access_beat[4:0]+:`PG_BUS_DW];
    end else if ((access_beat[BEAT_W-1:4] == 8'h08) && !access_beat[0]) begin
      read_data = xfer_view[`PG_BUS_DW*access_beat[3:1]+:`PG_BUS_DW];
    end
  end

  assign unused_inputs = ^{write_data, write_strobe};

  assign core_start_request = core_start_reg;
  assign core_halt_request = core_halt_reg;
  assign xfer_start = xfer_start_reg;

endmodule
