`include "pg_defs.vh"

module pg_repair_regs #(
    parameter NUM_CORES = 4,
    parameter NUM_UNITS = 6,
    parameter NUM_INIT = 2 * NUM_CORES + 2,
    parameter [NUM_CORES*NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_CORES * NUM_UNITS{3'b001}}
) (
    input wire clk,
    input wire rst_n,

    input  wire [          11:0] access_beat,
    input  wire                  write_enable,
    input  wire [           4:0] write_initiator,
    input  wire [`PG_BUS_DW-1:0] write_data,
    input  wire [`PG_BUS_SW-1:0] write_strobe,
    output reg  [`PG_BUS_DW-1:0] read_data,
    output wire [          31:0] repair_cfg_word,

    output wire [NUM_CORES*NUM_UNITS*3-1:0] fmap_op,
    output wire [NUM_CORES*NUM_UNITS*2-1:0] fmap_mux,
    output wire [NUM_CORES*NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    output wire [NUM_CORES-1:0] router_delay_only,
    output wire [NUM_CORES*4-1:0] class_healthy,
    output wire [NUM_CORES-1:0] fmap_empty,

    input wire [NUM_CORES*32-1:0] perf_reroutes,
    input wire [NUM_CORES*32-1:0] perf_fallback,
    input wire [NUM_CORES*32-1:0] perf_fallback_unmarked,
    input wire [NUM_CORES*32-1:0] engine_marked,
    input wire [NUM_CORES*32-1:0] engine_cycles,
    input wire [NUM_CORES*32-1:0] selftest_cycles,
    input wire [ NUM_CORES*4-1:0] defect_flags,
    input wire [ NUM_CORES*4-1:0] repair_status,

    output wire [   NUM_CORES-1:0] key_done,
    output wire [   NUM_CORES-1:0] repair_ctrl_selftest,
    output wire [   NUM_CORES-1:0] repair_ctrl_rebind,
    output wire [NUM_CORES*11-1:0] rebind_length,
    output wire [             1:0] repair_cfg,
    output wire [            31:0] barrier_limit,
    output wire [            31:0] watchdog_limit,

    input  wire [ NUM_INIT-1:0] fw_refused,
    input  wire [         31:0] fw_address,
    input  wire [          4:0] fw_initiator,
    input  wire [NUM_CORES-1:0] core_halted,
    input  wire                 host_refused,
    input  wire [         31:0] host_refused_address,
    output wire                 fw_event,

    output wire [  NUM_CORES*`PG_DUP_CTRL_W-1:0] dup_ctrl,
    output wire [ NUM_CORES*`PG_DUP_CLEAR_W-1:0] dup_clear,
    input  wire [NUM_CORES*`PG_DUP_STATUS_W-1:0] dup_status,
    input  wire [              NUM_CORES*32-1:0] dup_pairs,
    input  wire [              NUM_CORES*32-1:0] dup_mismatches,
    input  wire [              NUM_CORES*32-1:0] dup_record,
    input  wire [     NUM_CORES*NUM_UNITS*3-1:0] dup_suspect,
    input  wire [     NUM_CORES*NUM_UNITS*3-1:0] dup_participants
);

  localparam NU = NUM_UNITS;
  localparam WORD_W = 32;
  localparam BEAT_W = 12;
  localparam LEN_W = 11;
  localparam COUNT_W = 8;
  localparam ID_W = 5;
  localparam LSU_BASE = NUM_UNITS - 2;
  localparam [ID_W-1:0] HOST_ID = `PG_ID_HOST;
  localparam [ID_W-1:0] REPAIR_ID_BASE = `PG_ID_REPAIR_BASE;

  // beats of the global registers held here
  localparam [BEAT_W-1:0] BEAT_GLOBAL2 = 12'h002;
  localparam [BEAT_W-1:0] BEAT_GLOBAL3 = 12'h003;

  // repair blocks: beat 0x100 + 16*k + w
  localparam [4:0] REPAIR_REGION = 5'b00010;
  localparam [3:0] BEAT_FMAP0 = 4'd0;
  localparam [3:0] BEAT_FMAP1 = 4'd1;
  localparam [3:0] BEAT_FMAP2 = 4'd2;
  localparam [3:0] BEAT_DEFECT = 4'd4;
  localparam [3:0] BEAT_CONTROL = 4'd6;
  localparam [3:0] BEAT_DUP = 4'd7;
  localparam DUP_CTRL_W = `PG_DUP_CTRL_W;
  localparam DUP_CLEAR_W = `PG_DUP_CLEAR_W;
  localparam DUP_STATUS_W = `PG_DUP_STATUS_W;

  localparam [WORD_W-1:0] KEY_FIRST = `PG_KEY_FIRST;
  localparam [WORD_W-1:0] KEY_SECOND = `PG_KEY_SECOND;

  function [WORD_W-1:0] strobe_mask;
    input [3:0] strobe;
    begin
      strobe_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    end
  endfunction

  function [WORD_W-1:0] merge_word;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [3:0] strobe;
    begin
      merge_word = (old_value & ~strobe_mask(strobe)) | (new_value & strobe_mask(strobe));
    end
  endfunction

  // a path word holds operand k, producer p, path q at bit 16*k + 2*p + q
  function [WORD_W-1:0] path_mask;
    input integer unit_count;
    integer operand;
    integer producer;
    begin
      path_mask = {WORD_W{1'b0}};
      for (operand = 0; operand < 2; operand = operand + 1) begin
        for (producer = 0; producer < unit_count; producer = producer + 1) begin
          path_mask[16*operand+2*producer+:2] = 2'b11;
        end
      end
    end
  endfunction

  wire                in_repair = (access_beat[BEAT_W-1:7] == REPAIR_REGION);
  wire [         2:0] repair_core = access_beat[6:4];
  wire [         3:0] repair_beat = access_beat[3:0];
  wire [WORD_W*4-1:0] lane_data = write_data;

  // global repair and firewall registers
  reg  [         1:0] repair_cfg_reg;
  reg  [  WORD_W-1:0] barrier_reg;
  reg  [  WORD_W-1:0] watchdog_reg;
  reg  [  WORD_W-1:0] fw_address_reg;
  reg  [    ID_W-1:0] fw_initiator_reg;
  reg  [ COUNT_W-1:0] fw_count_reg;
  reg                 fw_valid_reg;
  reg                 fw_event_reg;

  wire                write_global2 = write_enable && (access_beat == BEAT_GLOBAL2);
  wire                write_global3 = write_enable && (access_beat == BEAT_GLOBAL3);

  always @(posedge clk) begin
    if (!rst_n) begin
      repair_cfg_reg <= `PG_REPAIR_CFG_RESET;
      barrier_reg    <= `PG_BARRIER_RESET;
      watchdog_reg   <= `PG_WATCHDOG_RESET;
    end else begin
      if (write_global2 && write_strobe[8]) begin
        repair_cfg_reg <= lane_data[64+:2];
      end
      if (write_global3) begin
        barrier_reg  <= merge_word(barrier_reg, lane_data[0+:WORD_W], write_strobe[3:0]);
        watchdog_reg <= merge_word(watchdog_reg, lane_data[32+:WORD_W], write_strobe[7:4]);
      end
    end
  end

  // refusal log: the lowest-numbered initiator of a cycle is logged, every refusal counted
  reg     [       4:0] refusals;
  reg     [  ID_W-1:0] refused_id;
  reg     [WORD_W-1:0] refused_address;
  integer              initiator;

  always @(*) begin
    refusals = {4'd0, host_refused};
    for (initiator = 0; initiator < NUM_INIT; initiator = initiator + 1) begin
      refusals = refusals + {4'd0, fw_refused[initiator]};
    end
    refused_id = host_refused ? HOST_ID : fw_initiator;
    refused_address = host_refused ? host_refused_address : fw_address;
  end

  wire any_refused = host_refused || (|fw_refused);
  wire fw_clear = write_global3 && write_strobe[15] && lane_data[127];
  wire [  COUNT_W:0] count_sum = {1'b0, fw_clear ? {COUNT_W{1'b0}} : fw_count_reg} +
      {{(COUNT_W - 4) {1'b0}}, refusals};

  always @(posedge clk) begin
    if (!rst_n) begin
      fw_valid_reg     <= 1'b0;
      fw_count_reg     <= {COUNT_W{1'b0}};
      fw_address_reg   <= {WORD_W{1'b0}};
      fw_initiator_reg <= {ID_W{1'b0}};
      fw_event_reg     <= 1'b0;
    end else begin
      fw_event_reg <= any_refused;
      if (any_refused) begin
        fw_valid_reg     <= 1'b1;
        fw_address_reg   <= refused_address;
        fw_initiator_reg <= refused_id;
      end else if (fw_clear) begin
        fw_valid_reg <= 1'b0;
      end
      if (any_refused || fw_clear) begin
        fw_count_reg <= count_sum[COUNT_W] ? {COUNT_W{1'b1}} : count_sum[COUNT_W-1:0];
      end
    end
  end

  wire [`PG_BUS_DW-1:0] global3_beat = {
    {fw_valid_reg, 15'd0, fw_count_reg, 3'd0, fw_initiator_reg},
    fw_address_reg,
    watchdog_reg,
    barrier_reg
  };

  // per-core repair blocks
  wire [8*16*`PG_BUS_DW-1:0] block_view;

  genvar gk;
  genvar gu;
  genvar go;
  generate
    for (gk = 0; gk < 8; gk = gk + 1) begin : g_block
      if (gk < NUM_CORES) begin : g_present
        localparam [NU*3-1:0] OPS_MASK = UNIT_OPS[gk*NU*`PG_OPS_W+:NU*`PG_OPS_W];
        localparam [WORD_W-1:0] OP_MASK = {{(WORD_W - NU * 3) {1'b0}}, OPS_MASK};
        localparam [WORD_W-1:0] MUX_MASK = {{(WORD_W - NU * 2) {1'b0}}, {(NU * 2) {1'b1}}};
        localparam [WORD_W-1:0] PATH_MASK = path_mask(NU);
        localparam [2:0] CORE_INDEX = gk;
        localparam [ID_W-1:0] REPAIR_ID = REPAIR_ID_BASE + gk;

        reg [WORD_W-1:0] op_reg;
        reg [WORD_W-1:0] mux_reg;
        reg [WORD_W-1:0] path_reg[0:7];
        reg delay_only_reg;
        reg [LEN_W-1:0] rebind_len_reg;
        reg key_armed_reg;
        reg key_done_reg;
        reg ctrl_selftest_reg;
        reg ctrl_rebind_reg;
        reg [DUP_CTRL_W-1:0] dup_ctrl_reg;

        wire block_write = write_enable && in_repair && (repair_core == CORE_INDEX);
        wire write_fmap0 = block_write && (repair_beat == BEAT_FMAP0);
        wire write_fmap1 = block_write && (repair_beat == BEAT_FMAP1);
        wire write_fmap2 = block_write && (repair_beat == BEAT_FMAP2);
        wire write_defect = block_write && (repair_beat == BEAT_DEFECT);
        wire write_control = block_write && (repair_beat == BEAT_CONTROL);
        wire write_dup = block_write && (repair_beat == BEAT_DUP);
        wire key_write = write_control && (write_initiator == REPAIR_ID) && (|write_strobe[3:0]);
        wire key_whole = (write_strobe[3:0] == 4'hF);
        wire busy = repair_status[4*gk];

        // path words c = 0 to 7, two at beat 0, four at beat 1, two at beat 2
        wire [8*WORD_W-1:0] path_write_data = {
          lane_data[32+:WORD_W], lane_data[0+:WORD_W], lane_data, lane_data[64+:2*WORD_W]
        };
        wire [8*4-1:0] path_write_strobe = {write_strobe[7:0], write_strobe, write_strobe[15:8]};
        wire [7:0] path_write_beat = {{2{write_fmap2}}, {4{write_fmap1}}, {2{write_fmap0}}};

        always @(posedge clk) begin
          if (!rst_n) begin
            op_reg  <= {WORD_W{1'b0}};
            mux_reg <= {WORD_W{1'b0}};
          end else if (write_fmap0) begin
            op_reg  <= merge_word(op_reg, lane_data[0+:WORD_W], write_strobe[3:0]) & OP_MASK;
            mux_reg <= merge_word(mux_reg, lane_data[32+:WORD_W], write_strobe[7:4]) & MUX_MASK;
          end
        end

        for (gu = 0; gu < 8; gu = gu + 1) begin : g_path
          localparam [WORD_W-1:0] WORD_MASK = (gu < NU) ? PATH_MASK : {WORD_W{1'b0}};

          always @(posedge clk) begin
            if (!rst_n) begin
              path_reg[gu] <= {WORD_W{1'b0}};
            end else if (path_write_beat[gu]) begin
              path_reg[gu] <= merge_word(path_reg[gu], path_write_data[gu*WORD_W+:WORD_W],
                                         path_write_strobe[gu*4+:4]) & WORD_MASK;
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            delay_only_reg <= 1'b0;
            rebind_len_reg <= {LEN_W{1'b0}};
          end else begin
            if (write_defect && write_strobe[4]) begin
              delay_only_reg <= lane_data[32];
            end
            if (write_control) begin
              rebind_len_reg <= {
                write_strobe[13] ? lane_data[104+:3] : rebind_len_reg[10:8],
                write_strobe[12] ? lane_data[96+:8] : rebind_len_reg[7:0]
              };
            end
          end
        end

        // key sequence and control pulses
        always @(posedge clk) begin
          if (!rst_n) begin
            key_armed_reg     <= 1'b0;
            key_done_reg      <= 1'b0;
            ctrl_selftest_reg <= 1'b0;
            ctrl_rebind_reg   <= 1'b0;
          end else begin
            key_done_reg <= key_write && key_whole && key_armed_reg &&
                (lane_data[0+:WORD_W] == KEY_SECOND);
            if (key_write) begin
              key_armed_reg <= key_whole && (lane_data[0+:WORD_W] == KEY_FIRST);
            end
            ctrl_selftest_reg <= write_control && write_strobe[4] && lane_data[32] && !busy &&
                core_halted[gk];
            ctrl_rebind_reg <= write_control && write_strobe[4] && lane_data[33] && !busy;
          end
        end

        // DUP_CTRL
        always @(posedge clk) begin
          if (!rst_n) begin
            dup_ctrl_reg <= {DUP_CTRL_W{1'b0}};
          end else if (write_dup && write_strobe[0]) begin
            dup_ctrl_reg <= lane_data[0+:DUP_CTRL_W];
          end
        end

        // DUP_STATUS clears reach the report in the write's own cycle, so a report that meets
        // one wins over it as the meeting rules require
        wire [DUP_CLEAR_W-1:0] dup_clear_now = lane_data[32+:DUP_CLEAR_W] &
            {DUP_CLEAR_W{write_dup && write_strobe[4]}};

        wire [WORD_W-1:0] dup_ctrl_word = {{(WORD_W - DUP_CTRL_W) {1'b0}}, dup_ctrl_reg};
        wire [WORD_W-1:0] dup_status_word = {
          {(WORD_W - DUP_STATUS_W) {1'b0}}, dup_status[DUP_STATUS_W*gk+:DUP_STATUS_W]
        };
        wire [WORD_W-1:0] dup_suspect_word = {
          {(WORD_W - NU * 3) {1'b0}}, dup_suspect[gk*NU*3+:NU*3]
        };
        wire [WORD_W-1:0] dup_participants_word = {
          {(WORD_W - NU * 3) {1'b0}}, dup_participants[gk*NU*3+:NU*3]
        };

        // healthy classes from the mix and the map
        wire [NU-1:0] unit_ports_ok;
        wire [NU-1:0] alu_ok;
        wire [NU-1:0] shift_ok;
        wire [NU-1:0] mac_ok;

        for (gu = 0; gu < NU; gu = gu + 1) begin : g_unit
          assign unit_ports_ok[gu] = !mux_reg[2*gu] && !mux_reg[2*gu+1];
          assign alu_ok[gu] = OPS_MASK[3*gu+`PG_OPS_ALU] && !op_reg[3*gu+`PG_OPS_ALU] &&
              unit_ports_ok[gu];
          assign shift_ok[gu] = OPS_MASK[3*gu+`PG_OPS_SHIFT] && !op_reg[3*gu+`PG_OPS_SHIFT] &&
              unit_ports_ok[gu];
          assign mac_ok[gu] = OPS_MASK[3*gu+`PG_OPS_MAC] && !op_reg[3*gu+`PG_OPS_MAC] &&
              unit_ports_ok[gu];
        end

        wire [3:0] healthy = {|unit_ports_ok[NU-1:LSU_BASE], |mac_ok, |shift_ok, |alu_ok};
        wire [3:0] flags = defect_flags[4*gk+:4];
        wire diag_done = flags[0];

        // the class bits read as zero until diagnosis is done, so DEFECT is clear at boot start
        wire [WORD_W-1:0] defect_word = {20'd0, flags, 4'd0, healthy & {4{diag_done}}};

        // fault map as the router sees it
        assign fmap_op[gk*NU*3+:NU*3]  = op_reg[NU*3-1:0];
        assign fmap_mux[gk*NU*2+:NU*2] = mux_reg[NU*2-1:0];
        for (gu = 0; gu < NU; gu = gu + 1) begin : g_consumer
          for (go = 0; go < 2; go = go + 1) begin : g_operand
            assign fmap_path[gk*4*NU*NU+((2*gu+go)*NU)*2+:2*NU] = path_reg[gu][16*go+:2*NU];
          end
        end

        assign router_delay_only[gk] = delay_only_reg;
        assign class_healthy[4*gk+:4] = healthy;
        assign fmap_empty[gk] = !(|{op_reg, mux_reg, path_reg[0], path_reg[1], path_reg[2], path_reg[3],
            path_reg[4], path_reg[5], path_reg[6], path_reg[7]});
        assign key_done[gk] = key_done_reg;
        assign repair_ctrl_selftest[gk] = ctrl_selftest_reg;
        assign repair_ctrl_rebind[gk] = ctrl_rebind_reg;
        assign rebind_length[LEN_W*gk+:LEN_W] = rebind_len_reg;
        assign dup_ctrl[DUP_CTRL_W*gk+:DUP_CTRL_W] = dup_ctrl_reg;
        assign dup_clear[DUP_CLEAR_W*gk+:DUP_CLEAR_W] = dup_clear_now;

        assign block_view[gk*16*`PG_BUS_DW+:16*`PG_BUS_DW] = {
          {(7 * `PG_BUS_DW) {1'b0}},
          {32'd0, dup_participants_word, dup_suspect_word, dup_record[32*gk+:32]},
          {dup_mismatches[32*gk+:32], dup_pairs[32*gk+:32], dup_status_word, dup_ctrl_word},
          {{21'd0, rebind_len_reg}, {28'd0, repair_status[4*gk+:4]}, 32'd0, 32'd0},
          {
            selftest_cycles[32*gk+:32],
            engine_cycles[32*gk+:32],
            engine_marked[32*gk+:32],
            perf_fallback_unmarked[32*gk+:32]
          },
          {
            perf_fallback[32*gk+:32], perf_reroutes[32*gk+:32], {31'd0, delay_only_reg}, defect_word
          },
          {`PG_BUS_DW{1'b0}},
          {64'd0, path_reg[7], path_reg[6]},
          {path_reg[5], path_reg[4], path_reg[3], path_reg[2]},
          {path_reg[1], path_reg[0], mux_reg, op_reg}
        };
      end else begin : g_absent
        assign block_view[gk*16*`PG_BUS_DW+:16*`PG_BUS_DW] = {(16 * `PG_BUS_DW) {1'b0}};
      end
    end
  endgenerate

  // read data of the current beat
  always @(*) begin
    read_data = {`PG_BUS_DW{1'b0}};
    if (in_repair) begin
      read_data = block_view[`PG_BUS_DW*access_beat[6:0]+:`PG_BUS_DW];
    end else if (access_beat == BEAT_GLOBAL3) begin
      read_data = global3_beat;
    end
  end

  assign repair_cfg_word = {30'd0, repair_cfg_reg};
  assign repair_cfg = repair_cfg_reg;
  assign barrier_limit = barrier_reg;
  assign watchdog_limit = watchdog_reg;
  assign fw_event = fw_event_reg;

endmodule
