`include "pg_defs.vh"

module pg_regs #(
    parameter NUM_CORES = 4,
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter IRQ_LINES = 16,
    parameter NUM_INIT = 2 * NUM_CORES + 2,
    parameter [NUM_CORES*NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_CORES * NUM_UNITS{3'b001}}
) (
    input wire clk,
    input wire rst_n,

    input  wire        host_req_valid,
    output wire        host_req_ready,
    input  wire [15:0] host_req_addr,
    input  wire        host_req_write,
    input  wire [31:0] host_req_wdata,
    input  wire [ 3:0] host_req_wstrb,
    output wire        host_rsp_valid,
    output wire [31:0] host_rsp_rdata,
    output wire [ 1:0] host_rsp_err,

    input  wire                     s_req_valid,
    output wire                     s_req_ready,
    input  wire [   `PG_BUS_AW-1:0] s_req_addr,
    input  wire                     s_req_write,
    input  wire [`PG_BUS_LEN_W-1:0] s_req_len,
    input  wire                     s_req_last,
    input  wire [   `PG_BUS_DW-1:0] s_req_wdata,
    input  wire [   `PG_BUS_SW-1:0] s_req_wstrb,
    output wire                     s_rsp_valid,
    input  wire                     s_rsp_ready,
    output wire [   `PG_BUS_DW-1:0] s_rsp_rdata,
    output wire [              1:0] s_rsp_err,
    output wire                     s_rsp_last,
    input  wire [ `PG_AXI_ID_W-1:0] s_req_id,

    input wire [31:0] boot_table_addr,

    output wire                             boot_request,
    output wire                             fetch_request,
    output wire [                     31:0] boot_table,
    output wire [                      3:0] num_tasks,
    output wire [                     15:0] win_base,
    output wire [        NUM_CORES*256-1:0] task_words,
    output wire [                  8*3-1:0] remap_core,
    input  wire                             num_tasks_write,
    input  wire [                      3:0] num_tasks_value,
    input  wire                             table_write,
    input  wire [                      3:0] table_write_beat,
    input  wire [           `PG_BUS_DW-1:0] table_write_data,
    input  wire [          NUM_CORES*4-1:0] task_state,
    input  wire [                     15:0] coord_status,
    input  wire                             boot_busy,
    input  wire                             boot_done,
    input  wire                             boot_error,
    input  wire [            NUM_CORES-1:0] tasks_ended,
    input  wire [                     31:0] boot_cycles,
    input  wire [NUM_CORES*`PG_STATE_W-1:0] core_state,

    output wire [         NUM_CORES-1:0] core_start_request,
    output wire [         NUM_CORES-1:0] core_halt_request,
    output wire [NUM_CORES*`PG_PC_W-1:0] core_entry,
    output wire [NUM_CORES*`PG_PC_W-1:0] core_vbase,
    input  wire [         NUM_CORES-1:0] core_running,
    input  wire [         NUM_CORES-1:0] core_halted,
    input  wire [NUM_CORES*`PG_PC_W-1:0] core_epc,
    input  wire [       NUM_CORES*4-1:0] core_cause,
    input  wire [      NUM_CORES*32-1:0] perf_cycles,
    input  wire [      NUM_CORES*32-1:0] perf_bundles,
    input  wire [      NUM_CORES*32-1:0] perf_interlock,
    input  wire [      NUM_CORES*32-1:0] perf_hold_bank,
    input  wire [      NUM_CORES*32-1:0] perf_hold_merge,
    input  wire [      NUM_CORES*32-1:0] perf_hold_remote,
    input  wire [      NUM_CORES*32-1:0] perf_hold_ext,
    input  wire [      NUM_CORES*32-1:0] ecc_count,
    input  wire [      NUM_CORES*16-1:0] ecc_addr,
    input  wire [         NUM_CORES-1:0] ecc_uncorrectable,
    input  wire [         NUM_CORES-1:0] bus_error,

    output wire [NUM_CORES*`PG_BUS_AW-1:0] xfer_descriptor,
    output wire [           NUM_CORES-1:0] xfer_start,
    input  wire [           NUM_CORES-1:0] xfer_busy,
    input  wire [           NUM_CORES-1:0] xfer_done,
    input  wire [           NUM_CORES-1:0] xfer_error,
    input  wire [           NUM_CORES-1:0] xfer_status_aborted,
    input  wire [         NUM_CORES*2-1:0] xfer_code,
    input  wire [NUM_CORES*`PG_BUS_AW-1:0] xfer_error_address,

    output wire [          NUM_CORES*NUM_UNITS*3-1:0] fmap_op,
    output wire [          NUM_CORES*NUM_UNITS*2-1:0] fmap_mux,
    output wire [NUM_CORES*NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    output wire [                      NUM_CORES-1:0] router_delay_only,
    output wire [                    NUM_CORES*4-1:0] class_healthy,
    input  wire [                   NUM_CORES*32-1:0] perf_reroutes,
    input  wire [                   NUM_CORES*32-1:0] perf_fallback,
    input  wire [                   NUM_CORES*32-1:0] perf_fallback_unmarked,
    input  wire [                   NUM_CORES*32-1:0] engine_marked,
    input  wire [                   NUM_CORES*32-1:0] engine_cycles,
    input  wire [                   NUM_CORES*32-1:0] selftest_cycles,
    input  wire [                    NUM_CORES*4-1:0] defect_flags,
    input  wire [                    NUM_CORES*4-1:0] repair_status,
    output wire [                      NUM_CORES-1:0] key_done,
    output wire [                      NUM_CORES-1:0] repair_ctrl_selftest,
    output wire [                      NUM_CORES-1:0] repair_ctrl_rebind,
    output wire [                   NUM_CORES*11-1:0] rebind_length,
    output wire [                                1:0] repair_cfg,
    output wire [                               31:0] barrier_limit,
    output wire [                               31:0] watchdog_limit,

    output wire [         NUM_CORES-1:0] fmap_empty,
    input  wire                          remap_write,
    input  wire [                   2:0] remap_task,
    input  wire [                   2:0] remap_value,
    input  wire [         NUM_CORES-1:0] entry_write,
    input  wire [NUM_CORES*`PG_PC_W-1:0] entry_value,

    input  wire                boot_running,
    input  wire [NUM_INIT-1:0] fw_refused,
    input  wire [        31:0] fw_address,
    input  wire [         4:0] fw_initiator,
    output wire                fw_event,

    output wire [                11:0] irq_access_beat,
    output wire                        irq_write_enable,
    output wire [      `PG_BUS_DW-1:0] irq_write_data,
    output wire [      `PG_BUS_SW-1:0] irq_write_strobe,
    input  wire [      `PG_BUS_DW-1:0] irq_read_data,
    input  wire [`PG_IRQ_STATUS_W-1:0] irq_status_bits,
    input  wire [`PG_IRQ_STATUS_W-1:0] irq_enable_bits,

    output wire [  NUM_CORES*`PG_DUP_CTRL_W-1:0] dup_ctrl,
    output wire [ NUM_CORES*`PG_DUP_CLEAR_W-1:0] dup_clear,
    input  wire [NUM_CORES*`PG_DUP_STATUS_W-1:0] dup_status,
    input  wire [              NUM_CORES*32-1:0] dup_pairs,
    input  wire [              NUM_CORES*32-1:0] dup_mismatches,
    input  wire [              NUM_CORES*32-1:0] dup_record,
    input  wire [     NUM_CORES*NUM_UNITS*3-1:0] dup_suspect,
    input  wire [     NUM_CORES*NUM_UNITS*3-1:0] dup_participants
);

  localparam BEAT_W = 12;
  localparam WORD_W = 32;
  localparam ID_W = `PG_AXI_ID_W;
  localparam [ID_W-1:0] HOST_ID = `PG_ID_HOST;
  localparam TASK_WORDS = 8;
  localparam IRQ_STATUS_W = `PG_IRQ_STATUS_W;

  localparam [BEAT_W-1:0] BEAT_GLOBAL0 = 12'h000;
  localparam [BEAT_W-1:0] BEAT_GLOBAL1 = 12'h001;
  localparam [BEAT_W-1:0] BEAT_GLOBAL2 = 12'h002;

  localparam [WORD_W-1:0] CONFIG_VALUE = {
    8'd0, IRQ_LINES[7:0], NUM_REGS[7:0], NUM_UNITS[3:0], NUM_CORES[3:0]
  };

  // access stage
  reg                                    access_valid_reg;
  reg                                    access_bus_reg;
  reg                                    access_write_reg;
  reg  [                     BEAT_W-1:0] access_beat_reg;
  reg  [                            1:0] access_lane_reg;
  reg  [                 `PG_BUS_DW-1:0] access_wdata_reg;
  reg  [                 `PG_BUS_SW-1:0] access_wstrb_reg;
  reg  [                            3:0] access_count_reg;
  reg                                    access_last_reg;
  reg  [                       ID_W-1:0] access_id_reg;
  reg                                    access_refused_reg;
  wire                                   host_refused;
  reg                                    priority_bus_reg;

  wire                                   response_room;
  wire                                   access_needs_response;
  wire                                   access_fire;
  wire                                   access_retire;
  wire                                   access_load;
  wire                                   grant_bus;
  wire                                   grant_host;
  wire                                   write_enable;

  // registers
  reg                                    first_cycle_reg;
  reg                                    active_reg;
  reg                                    boot_request_reg;
  reg                                    fetch_request_reg;
  reg  [                     WORD_W-1:0] boot_table_reg;
  reg  [                            3:0] num_tasks_reg;
  reg  [                           15:0] win_base_reg;
  reg  [                     WORD_W-1:0] task_reg              [0:NUM_CORES*TASK_WORDS-1];
  reg  [                            2:0] remap_reg             [           0:NUM_CORES-1];

  // responses
  reg                                    host_rsp_valid_reg;
  reg  [                     WORD_W-1:0] host_rsp_rdata_reg;
  reg  [                            1:0] host_rsp_err_reg;
  wire                                   response_push;
  wire [                   `PG_BUS_DW:0] response_front;

  reg  [                 `PG_BUS_DW-1:0] read_data;
  wire [                 `PG_BUS_DW-1:0] global_beat0;
  wire [                 `PG_BUS_DW-1:0] global_beat1;
  wire [                 `PG_BUS_DW-1:0] global_beat2;
  wire [                       8*32-1:0] unit_ops_words;
  wire [                       8*32-1:0] remap_words;
  wire [                       8*32-1:0] task_state_words;
  wire [NUM_CORES*TASK_WORDS*WORD_W-1:0] task_flat;
  wire [        8*TASK_WORDS*WORD_W-1:0] task_view;
  wire [                 `PG_BUS_DW-1:0] core_read_data;
  wire [                     WORD_W-1:0] status_word;

  wire [                     WORD_W-1:0] boot_table_word;
  wire [                           15:0] win_base_bits;
  wire                                   unused_inputs;
  wire [                 `PG_BUS_DW-1:0] repair_read_data;
  wire [                     WORD_W-1:0] repair_cfg_word;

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

  // lane view of the write beat
  function [WORD_W-1:0] lane_data;
    input [`PG_BUS_DW-1:0] data;
    input [1:0] lane;
    begin
      lane_data = data[32*lane+:32];
    end
  endfunction

  function [3:0] lane_strobe;
    input [`PG_BUS_SW-1:0] strobe;
    input [1:0] lane;
    begin
      lane_strobe = strobe[4*lane+:4];
    end
  endfunction

  // arbitration between the host port and the crossbar
  assign access_needs_response = access_bus_reg && (!access_write_reg || access_last_reg);
  assign access_fire = access_valid_reg && (!access_needs_response || response_room);
  assign access_retire = access_fire &&
      (access_write_reg || !access_bus_reg || (access_count_reg == 4'd0));
  assign access_load = active_reg && (!access_valid_reg || access_retire);
  assign grant_bus = s_req_valid && (!host_req_valid || priority_bus_reg);
  assign grant_host = host_req_valid && !grant_bus;
  assign s_req_ready = access_load && (!host_req_valid || priority_bus_reg);
  assign host_req_ready = access_load && !grant_bus;
  assign write_enable = access_fire && access_write_reg && !access_refused_reg;

  // the host's direct writes pass the same rules as the crossbar's
  localparam [`PG_BUS_AW-1:0] CSR_BASE = `PG_ADDR_CSR_BASE;
  localparam PORT_HOST = 2 * NUM_CORES;

  wire [`PG_BUS_AW-1:0] host_cluster_addr = {CSR_BASE[`PG_BUS_AW-1:16], host_req_addr};
  wire [`PG_BUS_SW-1:0] host_strobe = {12'd0, host_req_wstrb} << (4 * host_req_addr[3:2]);
  wire [  NUM_INIT-1:0] host_target = {{(NUM_INIT - 1) {1'b0}}, 1'b1} << (NUM_INIT - 1);

  pg_firewall #(
      .NUM_CORES  (NUM_CORES),
      .INDEX      (PORT_HOST),
      .NUM_TARGETS(NUM_INIT)
  ) u_host_firewall (
      .addr           (host_cluster_addr),
      .write          (host_req_write),
      .len            ({`PG_BUS_LEN_W{1'b0}}),
      .wstrb          (host_strobe),
      .target         (host_target),
      .boot_running   (boot_running),
      .core_halted    (core_halted),
      .rights_local   ({NUM_CORES{1'b0}}),
      .rights_own_ptcm({NUM_CORES{1'b0}}),
      .rights_master  ({NUM_CORES{1'b0}}),
      .rights_host    ({NUM_CORES{1'b0}}),
      .refused        (host_refused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= 1'b0;
      access_bus_reg   <= 1'b0;
      access_write_reg <= 1'b0;
      access_beat_reg  <= {BEAT_W{1'b0}};
      access_lane_reg  <= 2'd0;
      access_wstrb_reg <= {`PG_BUS_SW{1'b0}};
      access_count_reg <= 4'd0;
      access_last_reg  <= 1'b0;
      access_id_reg    <= HOST_ID;
      access_refused_reg <= 1'b0;
      priority_bus_reg <= 1'b0;
    end else if (access_load && grant_bus) begin
      access_valid_reg <= 1'b1;
      access_bus_reg   <= 1'b1;
      access_write_reg <= s_req_write;
      access_beat_reg  <= s_req_addr[15:4];
      access_lane_reg  <= 2'd0;
      access_wstrb_reg <= s_req_write ? s_req_wstrb : {`PG_BUS_SW{1'b0}};
      access_count_reg <= s_req_write ? 4'd0 : s_req_len;
      access_last_reg  <= s_req_last;
      access_id_reg    <= s_req_id;
      access_refused_reg <= 1'b0;
      priority_bus_reg <= 1'b0;
    end else if (access_load && grant_host) begin
      access_valid_reg <= 1'b1;
      access_bus_reg <= 1'b0;
      access_write_reg <= host_req_write;
      access_beat_reg <= host_req_addr[15:4];
      access_lane_reg <= host_req_addr[3:2];
      access_wstrb_reg <= host_req_write ? ({12'd0, host_req_wstrb} << (4 * host_req_addr[3:2])) :
          {`PG_BUS_SW{1'b0}};
      access_count_reg <= 4'd0;
      access_last_reg <= 1'b1;
      access_id_reg <= HOST_ID;
      access_refused_reg <= host_refused;
      priority_bus_reg <= 1'b1;
    end else if (access_retire) begin
      access_valid_reg <= 1'b0;
    end else if (access_fire) begin
      access_beat_reg  <= access_beat_reg + 1'b1;
      access_count_reg <= access_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (access_load && grant_bus) begin
      access_wdata_reg <= s_req_wdata;
    end else if (access_load && grant_host) begin
      access_wdata_reg <= {4{host_req_wdata}};
    end
  end

  // read data, registered into the response paths
  assign status_word = {
    16'd0, {(8 - NUM_CORES) {1'b0}}, tasks_ended, 5'd0, boot_error, boot_done, boot_busy
  };
  assign global_beat0 = {status_word, 32'd0, CONFIG_VALUE, `PG_ID_VALUE};
  assign global_beat1 = {
    {28'd0, num_tasks_reg},
    boot_table_reg,
    {{(WORD_W - IRQ_STATUS_W) {1'b0}}, irq_enable_bits},
    {{(WORD_W - IRQ_STATUS_W) {1'b0}}, irq_status_bits}
  };
  assign global_beat2 = {
    {16'd0, coord_status}, repair_cfg_word, boot_cycles, {win_base_reg, 16'd0}
  };

  genvar gk;
  genvar gw;
  generate
    for (gk = 0; gk < 8; gk = gk + 1) begin : g_table
      if (gk < NUM_CORES) begin : g_present
        assign unit_ops_words[32*gk+:32] = {
          {(32 - NUM_UNITS * `PG_OPS_W) {1'b0}},
          UNIT_OPS[gk*NUM_UNITS*`PG_OPS_W+:NUM_UNITS*`PG_OPS_W]
        };
        assign remap_words[32*gk+:32] = {29'd0, remap_reg[gk]};
        assign task_state_words[32*gk+:32] = {27'd0, task_state[4*gk+3], 1'b0, task_state[4*gk+:3]};
        assign remap_core[3*gk+:3] = remap_reg[gk];
        assign task_view[gk*TASK_WORDS*WORD_W+:TASK_WORDS*WORD_W] =
            task_flat[gk*TASK_WORDS*WORD_W+:TASK_WORDS*WORD_W];
      end else begin : g_absent
        assign unit_ops_words[32*gk+:32] = 32'd0;
        assign remap_words[32*gk+:32] = 32'd0;
        assign task_state_words[32*gk+:32] = 32'd0;
        assign remap_core[3*gk+:3] = gk[2:0];
        assign task_view[gk*TASK_WORDS*WORD_W+:TASK_WORDS*WORD_W] = {(TASK_WORDS * WORD_W) {1'b0}};
      end
    end

    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_core
      for (gw = 0; gw < TASK_WORDS; gw = gw + 1) begin : g_task_word
        assign task_flat[(gk*TASK_WORDS+gw)*WORD_W+:WORD_W] = task_reg[gk*TASK_WORDS+gw];
      end
    end
  endgenerate

  // read data by beat
  always @(*) begin
    read_data = repair_read_data;
    if (access_beat_reg == BEAT_GLOBAL0) begin
      read_data = global_beat0;
    end else if (access_beat_reg == BEAT_GLOBAL1) begin
      read_data = global_beat1;
    end else if (access_beat_reg == BEAT_GLOBAL2) begin
      read_data = global_beat2;
    end else if (access_beat_reg[BEAT_W-1:1] == 11'h002) begin
      read_data = unit_ops_words[128*access_beat_reg[0]+:128];
    end else if (access_beat_reg[BEAT_W-1:1] == 11'h010) begin
      read_data = remap_words[128*access_beat_reg[0]+:128];
    end else if (access_beat_reg[BEAT_W-1:1] == 11'h012) begin
      read_data = task_state_words[128*access_beat_reg[0]+:128];
    end else if (access_beat_reg[BEAT_W-1:4] == 8'h01) begin
      read_data = task_view[128*access_beat_reg[3:0]+:128];
    end else if ((access_beat_reg[BEAT_W-1:5] == 7'h02) || (access_beat_reg[BEAT_W-1:4] == 8'h08)) begin
      read_data = core_read_data;
    end else if (access_beat_reg[BEAT_W-1:4] == 8'h06) begin
      read_data = irq_read_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_rsp_valid_reg <= 1'b0;
    end else begin
      host_rsp_valid_reg <= access_fire && !access_bus_reg;
    end
  end

  always @(posedge clk) begin
    if (access_fire && !access_bus_reg) begin
      host_rsp_err_reg   <= access_refused_reg ? `PG_RSP_DECERR : `PG_RSP_OKAY;
      host_rsp_rdata_reg <= lane_data(read_data, access_lane_reg);
    end
  end

  // two entries, so the access stage streams without waiting on s_rsp_ready
  assign response_push = access_fire && access_needs_response;

  pg_fifo #(
      .WIDTH(`PG_BUS_DW + 1),
      .DEPTH(2)
  ) u_response (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(response_push),
      .s_ready(response_room),
      .s_data ({access_write_reg || (access_count_reg == 4'd0), read_data}),
      .m_valid(s_rsp_valid),
      .m_ready(s_rsp_ready),
      .m_data (response_front)
  );

  assign s_rsp_rdata = response_front[`PG_BUS_DW-1:0];
  assign s_rsp_last = response_front[`PG_BUS_DW];
  assign s_rsp_err = `PG_RSP_OKAY;

  // address bits outside the block and below a word
  assign unused_inputs = ^{host_req_addr[1:0], s_req_addr[31:16], s_req_addr[3:0]};

  // global registers
  assign boot_table_word = merge_word(
      boot_table_reg, access_wdata_reg[95:64], access_wstrb_reg[11:8]
  );
  assign win_base_bits = {
    access_wstrb_reg[3] ? access_wdata_reg[31:24] : win_base_reg[15:8],
    access_wstrb_reg[2] ? access_wdata_reg[23:16] : win_base_reg[7:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      first_cycle_reg   <= 1'b1;
      active_reg        <= 1'b0;
      boot_request_reg  <= 1'b0;
      fetch_request_reg <= 1'b0;
      boot_table_reg    <= boot_table_addr;
      num_tasks_reg     <= 4'd0;
      win_base_reg      <= 16'd0;
    end else begin
      first_cycle_reg   <= 1'b0;
      active_reg        <= 1'b1;
      boot_request_reg  <= 1'b0;
      fetch_request_reg <= 1'b0;

      if (write_enable && (access_beat_reg == BEAT_GLOBAL0) && access_wstrb_reg[8]) begin
        boot_request_reg  <= access_wdata_reg[64];
        fetch_request_reg <= access_wdata_reg[65];
      end

      if (write_enable && (access_beat_reg == BEAT_GLOBAL1)) begin
        boot_table_reg <= boot_table_word;
        if (access_wstrb_reg[12]) begin
          num_tasks_reg <= access_wdata_reg[99:96];
        end
      end

      // the strap is sampled with boot_auto, in the first cycle after reset
      if (first_cycle_reg) begin
        boot_table_reg <= boot_table_addr;
      end

      if (write_enable && (access_beat_reg == BEAT_GLOBAL2)) begin
        win_base_reg <= win_base_bits;
      end

      if (num_tasks_write) begin
        num_tasks_reg <= num_tasks_value;
      end
    end
  end

  // task table
  generate
    for (gk = 0; gk < NUM_CORES * TASK_WORDS; gk = gk + 1) begin : g_task
      localparam [BEAT_W-1:0] TASK_BEAT = 12'h010 + (gk >> 2);
      localparam integer TASK_LANE_INDEX = gk & 3;
      localparam [1:0] TASK_LANE = TASK_LANE_INDEX[1:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          task_reg[gk] <= {WORD_W{1'b0}};
        end else if (table_write && (table_write_beat == TASK_BEAT[3:0])) begin
          task_reg[gk] <= lane_data(table_write_data, TASK_LANE);
        end else if (write_enable && (access_beat_reg == TASK_BEAT)) begin
          task_reg[gk] <= merge_word(
              task_reg[gk],
              lane_data(
                  access_wdata_reg, TASK_LANE
              ),
              lane_strobe(
                  access_wstrb_reg, TASK_LANE)
          );
        end
      end
    end

    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_block
      localparam [BEAT_W-1:0] REMAP_BEAT = 12'h020 + (gk >> 2);
      localparam LANE = gk & 3;
      localparam [2:0] REMAP_RESET = gk;
      localparam [2:0] REMAP_INDEX = gk;

      always @(posedge clk) begin
        if (!rst_n) begin
          remap_reg[gk] <= REMAP_RESET;
        end else if (remap_write && (remap_task == REMAP_INDEX)) begin
          remap_reg[gk] <= remap_value;
        end else if (write_enable && (access_beat_reg == REMAP_BEAT) &&
                     access_wstrb_reg[4*LANE]) begin
          remap_reg[gk] <= access_wdata_reg[32*LANE+:3];
        end
      end
    end
  endgenerate

  // core and transfer blocks
  pg_core_regs #(
      .NUM_CORES(NUM_CORES)
  ) u_core_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .access_beat        (access_beat_reg),
      .write_enable       (write_enable),
      .write_data         (access_wdata_reg),
      .write_strobe       (access_wstrb_reg),
      .read_data          (core_read_data),
      .core_start_request (core_start_request),
      .core_halt_request  (core_halt_request),
      .core_entry         (core_entry),
      .core_vbase         (core_vbase),
      .entry_write        (entry_write),
      .entry_value        (entry_value),
      .core_state         (core_state),
      .core_running       (core_running),
      .core_halted        (core_halted),
      .core_epc           (core_epc),
      .core_cause         (core_cause),
      .perf_cycles        (perf_cycles),
      .perf_bundles       (perf_bundles),
      .perf_interlock     (perf_interlock),
      .perf_hold_bank     (perf_hold_bank),
      .perf_hold_merge    (perf_hold_merge),
      .perf_hold_remote   (perf_hold_remote),
      .perf_hold_ext      (perf_hold_ext),
      .ecc_count          (ecc_count),
      .ecc_addr           (ecc_addr),
      .ecc_uncorrectable  (ecc_uncorrectable),
      .bus_error          (bus_error),
      .xfer_descriptor    (xfer_descriptor),
      .xfer_start         (xfer_start),
      .xfer_busy          (xfer_busy),
      .xfer_done          (xfer_done),
      .xfer_error         (xfer_error),
      .xfer_status_aborted(xfer_status_aborted),
      .xfer_code          (xfer_code),
      .xfer_error_address (xfer_error_address)
  );

  // repair blocks, repair configuration and the refusal log
  pg_repair_regs #(
      .NUM_CORES(NUM_CORES),
      .NUM_UNITS(NUM_UNITS),
      .NUM_INIT (NUM_INIT),
      .UNIT_OPS (UNIT_OPS)
  ) u_repair (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .access_beat           (access_beat_reg),
      .write_enable          (write_enable),
      .write_initiator       (access_id_reg),
      .write_data            (access_wdata_reg),
      .write_strobe          (access_wstrb_reg),
      .read_data             (repair_read_data),
      .repair_cfg_word       (repair_cfg_word),
      .fmap_op               (fmap_op),
      .fmap_mux              (fmap_mux),
      .fmap_path             (fmap_path),
      .router_delay_only     (router_delay_only),
      .class_healthy         (class_healthy),
      .fmap_empty            (fmap_empty),
      .perf_reroutes         (perf_reroutes),
      .perf_fallback         (perf_fallback),
      .perf_fallback_unmarked(perf_fallback_unmarked),
      .engine_marked         (engine_marked),
      .engine_cycles         (engine_cycles),
      .selftest_cycles       (selftest_cycles),
      .defect_flags          (defect_flags),
      .repair_status         (repair_status),
      .key_done              (key_done),
      .repair_ctrl_selftest  (repair_ctrl_selftest),
      .repair_ctrl_rebind    (repair_ctrl_rebind),
      .rebind_length         (rebind_length),
      .repair_cfg            (repair_cfg),
      .barrier_limit         (barrier_limit),
      .watchdog_limit        (watchdog_limit),
      .fw_refused            (fw_refused),
      .fw_address            (fw_address),
      .fw_initiator          (fw_initiator),
      .core_halted           (core_halted),
      .host_refused          (access_fire && access_refused_reg),
      .host_refused_address  ({CSR_BASE[`PG_BUS_AW-1:16], access_beat_reg, access_lane_reg, 2'b00}),
      .fw_event              (fw_event),
      .dup_ctrl              (dup_ctrl),
      .dup_clear             (dup_clear),
      .dup_status            (dup_status),
      .dup_pairs             (dup_pairs),
      .dup_mismatches        (dup_mismatches),
      .dup_record            (dup_record),
      .dup_suspect           (dup_suspect),
      .dup_participants      (dup_participants)
  );

  assign boot_request     = boot_request_reg;
  assign fetch_request    = fetch_request_reg;
  assign boot_table       = boot_table_reg;
  assign num_tasks        = num_tasks_reg;
  assign win_base         = win_base_reg;
  assign task_words       = task_flat;
  assign host_rsp_valid   = host_rsp_valid_reg;
  assign host_rsp_rdata   = host_rsp_rdata_reg;
  assign host_rsp_err     = host_rsp_err_reg;
  assign irq_access_beat  = access_beat_reg;
  assign irq_write_enable = write_enable;
  assign irq_write_data   = access_wdata_reg;
  assign irq_write_strobe = access_wstrb_reg;

endmodule
