`include "pg_defs.vh"

module pg_cluster #(
    parameter NUM_CORES = 4,
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_CORES*NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_CORES*NUM_UNITS*`PG_OPS_W{1'b0}},
    parameter IRQ_LINES = 16,
    parameter DUP_EPOCH = `PG_DUP_EPOCH
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [31:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire [`PG_AXI_ID_W-1:0] m_axi_awid,
    output wire [            31:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire                    m_axi_awlock,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [  `PG_AXI_DW-1:0] m_axi_wdata,
    output wire [  `PG_AXI_SW-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [`PG_AXI_ID_W-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    output wire [`PG_AXI_ID_W-1:0] m_axi_arid,
    output wire [            31:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire                    m_axi_arlock,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    input  wire [`PG_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `PG_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,

    input  wire [IRQ_LINES-1:0] irq_in,
    output wire                 irq_host,

    input  wire jtag_tck,
    input  wire jtag_tms,
    input  wire jtag_tdi,
    output wire jtag_tdo,
    input  wire jtag_trst_n,

    input wire        boot_auto,
    input wire [31:0] boot_table_addr
);

  localparam NUM_PORTS = 2 * NUM_CORES + 2;
  localparam PORT_HOST = 2 * NUM_CORES;
  localparam PORT_DEBUG = 2 * NUM_CORES + 1;
  localparam PORT_AXI = 2 * NUM_CORES;
  localparam PORT_REGS = 2 * NUM_CORES + 1;
  localparam OPS_W = NUM_CORES * NUM_UNITS * `PG_OPS_W;
  localparam CORE_OPS_W = NUM_UNITS * `PG_OPS_W;
  localparam AW = `PG_BUS_AW;
  localparam DW = `PG_BUS_DW;
  localparam SW = `PG_BUS_SW;
  localparam LW = `PG_BUS_LEN_W;
  localparam IW = `PG_AXI_ID_W;
  localparam PC_W = `PG_PC_W;
  localparam DEBUG_DR_W = `PG_DBG_DR_W;
  localparam SRC_W = `PG_IRQ_SRC_W;
  localparam BP = `PG_NUM_BREAKPOINTS;
  localparam SPACE_W = `PG_DBG_SPACE_W;
  localparam CLIENTS = 3;
  localparam CLIENT_XFER = 0;
  localparam CLIENT_TEST = 1;
  localparam CLIENT_ENGINE = 2;

  // every unit has an ALU and a multiplier; shifters on units 0, 2 and 3 where those
  // are not load-store units, and on the last unit too where that leaves fewer than two
  function [OPS_W-1:0] default_ops;
    input integer cores;
    integer core;
    integer unit;
    integer base;
    begin
      default_ops = {OPS_W{1'b0}};
      for (core = 0; core < cores; core = core + 1) begin
        for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
          base = `PG_OPS_W * (core * NUM_UNITS + unit);
          default_ops[base+`PG_OPS_ALU] = 1'b1;
          default_ops[base+`PG_OPS_SHIFT] = (unit == 0) ||
              (((unit == 2) || (unit == 3)) && (unit < NUM_UNITS - 2)) ||
              ((unit == NUM_UNITS - 1) && (NUM_UNITS < 5));
          default_ops[base+`PG_OPS_MAC] = 1'b1;
        end
      end
    end
  endfunction

  localparam [OPS_W-1:0] OPS = (UNIT_OPS == {OPS_W{1'b0}}) ? default_ops(NUM_CORES) : UNIT_OPS;

  // crossbar initiator side
  wire [                      NUM_PORTS-1:0] init_req_valid;
  wire [                      NUM_PORTS-1:0] init_req_ready;
  wire [                   NUM_PORTS*AW-1:0] init_req_addr;
  wire [                      NUM_PORTS-1:0] init_req_write;
  wire [                   NUM_PORTS*LW-1:0] init_req_len;
  wire [                      NUM_PORTS-1:0] init_req_last;
  wire [                   NUM_PORTS*DW-1:0] init_req_wdata;
  wire [                   NUM_PORTS*SW-1:0] init_req_wstrb;
  wire [                      NUM_PORTS-1:0] init_rsp_valid;
  wire [                      NUM_PORTS-1:0] init_rsp_ready;
  wire [                   NUM_PORTS*DW-1:0] init_rsp_rdata;
  wire [                    NUM_PORTS*2-1:0] init_rsp_err;
  wire [                      NUM_PORTS-1:0] init_rsp_last;

  // crossbar target side
  wire [                      NUM_PORTS-1:0] tgt_req_valid;
  wire [                      NUM_PORTS-1:0] tgt_req_ready;
  wire [                   NUM_PORTS*AW-1:0] tgt_req_addr;
  wire [                      NUM_PORTS-1:0] tgt_req_write;
  wire [                   NUM_PORTS*LW-1:0] tgt_req_len;
  wire [                      NUM_PORTS-1:0] tgt_req_last;
  wire [                   NUM_PORTS*DW-1:0] tgt_req_wdata;
  wire [                   NUM_PORTS*SW-1:0] tgt_req_wstrb;
  wire [                      NUM_PORTS-1:0] tgt_rsp_valid;
  wire [                      NUM_PORTS-1:0] tgt_rsp_ready;
  wire [                   NUM_PORTS*DW-1:0] tgt_rsp_rdata;
  wire [                    NUM_PORTS*2-1:0] tgt_rsp_err;
  wire [                      NUM_PORTS-1:0] tgt_rsp_last;
  wire [                   NUM_PORTS*IW-1:0] tgt_req_id;
  wire [                             IW-1:0] axi_rsp_id;

  // register block and host port
  wire                                       host_req_valid;
  wire                                       host_req_ready;
  wire [                               15:0] host_req_addr;
  wire                                       host_req_write;
  wire [                               31:0] host_req_wdata;
  wire [                                3:0] host_req_wstrb;
  wire                                       host_rsp_valid;
  wire [                               31:0] host_rsp_rdata;
  wire [                                1:0] host_rsp_err;
  wire [                               15:0] win_base;
  wire                                       boot_request;
  wire                                       fetch_request;
  wire [                               31:0] boot_table;
  wire [                                3:0] num_tasks;
  wire [                  NUM_CORES*256-1:0] task_words;
  wire [                            8*3-1:0] remap_core;
  wire                                       num_tasks_write;
  wire [                                3:0] num_tasks_value;
  wire                                       table_write;
  wire [                                3:0] table_write_beat;
  wire [                             DW-1:0] table_write_data;
  wire [                    NUM_CORES*4-1:0] task_state;
  wire [                               15:0] coord_status;
  wire                                       fetch_req_valid;
  wire                                       fetch_req_ready;
  wire [                             AW-1:0] fetch_req_addr;
  wire [                             LW-1:0] fetch_req_len;
  wire                                       fetch_rsp_valid;
  wire [                             DW-1:0] fetch_rsp_rdata;
  wire [                                1:0] fetch_rsp_err;
  wire                                       fetch_rsp_last;
  wire                                       boot_busy;
  wire                                       boot_done;
  wire                                       boot_error;
  wire [                      NUM_CORES-1:0] tasks_ended;
  wire [                               31:0] boot_cycles;
  wire [          NUM_CORES*`PG_STATE_W-1:0] core_state;
  wire                                       event_boot_done;
  wire                                       event_boot_error;
  wire                                       event_tasks_ended;

  // per-core control and status
  wire [                      NUM_CORES-1:0] core_start_request;
  wire [                      NUM_CORES-1:0] core_halt_request;
  wire [                 NUM_CORES*PC_W-1:0] core_entry_value;
  wire [                 NUM_CORES*PC_W-1:0] core_vbase;
  wire [                      NUM_CORES-1:0] core_start;
  wire [                 NUM_CORES*PC_W-1:0] core_entry;
  wire [                      NUM_CORES-1:0] core_halt_req;
  wire [                    NUM_CORES*3-1:0] core_task_id;
  wire [                      NUM_CORES-1:0] core_running;
  wire [                      NUM_CORES-1:0] core_halted;
  wire [                      NUM_CORES-1:0] core_exception;
  wire [                 NUM_CORES*PC_W-1:0] core_epc;
  wire [                    NUM_CORES*4-1:0] core_cause;

  // interrupt offers and takes
  wire [                      NUM_CORES-1:0] irq_offer_valid;
  wire [                NUM_CORES*SRC_W-1:0] irq_offer_source;
  wire [                      NUM_CORES-1:0] irq_take;
  wire [                NUM_CORES*SRC_W-1:0] irq_take_source;
  wire [                               11:0] irq_access_beat;
  wire                                       irq_write_enable;
  wire [                             DW-1:0] irq_write_data;
  wire [                             SW-1:0] irq_write_strobe;
  wire [                             DW-1:0] irq_read_data;
  wire [               `PG_IRQ_STATUS_W-1:0] irq_status_bits;
  wire [               `PG_IRQ_STATUS_W-1:0] irq_enable_bits;
  wire                                       fw_event;

  // duplicated execution
  wire [       NUM_CORES*`PG_DUP_CTRL_W-1:0] dup_ctrl;
  wire [      NUM_CORES*`PG_DUP_CLEAR_W-1:0] dup_clear;
  wire [     NUM_CORES*`PG_DUP_STATUS_W-1:0] dup_status;
  wire [                   NUM_CORES*32-1:0] dup_pairs;
  wire [                   NUM_CORES*32-1:0] dup_mismatches;
  wire [                   NUM_CORES*32-1:0] dup_record;
  wire [          NUM_CORES*NUM_UNITS*3-1:0] dup_suspect;
  wire [          NUM_CORES*NUM_UNITS*3-1:0] dup_participants;
  wire [                      NUM_CORES-1:0] dup_event;

  // debug requests to the cores
  wire [                      NUM_CORES-1:0] dbg_halt_req;
  wire [                      NUM_CORES-1:0] dbg_resume;
  wire [                      NUM_CORES-1:0] dbg_step;
  wire [                   NUM_CORES*BP-1:0] dbg_bp_enable;
  wire [              NUM_CORES*BP*PC_W-1:0] dbg_bp_addr;
  wire [                    NUM_CORES*2-1:0] dbg_halt_reason;
  wire [                    NUM_CORES*2-1:0] dbg_bp_hit;
  wire [                 NUM_CORES*PC_W-1:0] dbg_pc;
  wire [                      NUM_CORES-1:0] dbg_reg_valid;
  wire [                      NUM_CORES-1:0] dbg_reg_write;
  wire [              NUM_CORES*SPACE_W-1:0] dbg_reg_space;
  wire [                    NUM_CORES*6-1:0] dbg_reg_index;
  wire [                   NUM_CORES*32-1:0] dbg_reg_wdata;
  wire [                      NUM_CORES-1:0] dbg_reg_done;
  wire [                      NUM_CORES-1:0] dbg_reg_error;
  wire [                   NUM_CORES*32-1:0] dbg_reg_rdata;

  // host runs and debug commands on one core
  wire [                      NUM_CORES-1:0] host_run;
  wire [                      NUM_CORES-1:0] debug_hold;

  // counters and status of the cores
  wire [                   NUM_CORES*32-1:0] perf_cycles;
  wire [                   NUM_CORES*32-1:0] perf_bundles;
  wire [                   NUM_CORES*32-1:0] perf_interlock;
  wire [                   NUM_CORES*32-1:0] perf_hold_bank;
  wire [                   NUM_CORES*32-1:0] perf_hold_merge;
  wire [                   NUM_CORES*32-1:0] perf_hold_remote;
  wire [                   NUM_CORES*32-1:0] perf_hold_ext;
  wire [                   NUM_CORES*32-1:0] ecc_count;
  wire [                   NUM_CORES*16-1:0] ecc_addr;
  wire [                      NUM_CORES-1:0] ecc_uncorrectable;
  wire [                      NUM_CORES-1:0] bus_error;
  wire [                      NUM_CORES-1:0] dtcm_ready;

  // transfer controllers
  wire [                   NUM_CORES*AW-1:0] xfer_descriptor;
  wire [                      NUM_CORES-1:0] xfer_start;
  wire [                      NUM_CORES-1:0] xfer_busy;
  wire [                      NUM_CORES-1:0] xfer_done;
  wire [                      NUM_CORES-1:0] xfer_error;
  wire [                    NUM_CORES*2-1:0] xfer_code;
  wire [                   NUM_CORES*AW-1:0] xfer_error_address;
  wire [                      NUM_CORES-1:0] xfer_event_done;
  wire [                      NUM_CORES-1:0] xfer_event_error;
  wire [                      NUM_CORES-1:0] xfer_abort;
  wire [                      NUM_CORES-1:0] xfer_aborted;
  wire [                      NUM_CORES-1:0] xfer_status_aborted;
  wire [                      NUM_CORES-1:0] xfer_chain_mode;
  wire [                      NUM_CORES-1:0] xfer_direct_valid;
  wire [                      NUM_CORES-1:0] xfer_direct_ready;
  wire [                   NUM_CORES*AW-1:0] xfer_direct_source;
  wire [                   NUM_CORES*AW-1:0] xfer_direct_destination;
  wire [                   NUM_CORES*32-1:0] xfer_direct_length;

  // repair blocks, cores and coordinator
  wire [          NUM_CORES*NUM_UNITS*3-1:0] fmap_op;
  wire [          NUM_CORES*NUM_UNITS*2-1:0] fmap_mux;
  wire [NUM_CORES*NUM_UNITS*NUM_UNITS*4-1:0] fmap_path;
  wire [                      NUM_CORES-1:0] router_delay_only;
  wire [                    NUM_CORES*4-1:0] class_healthy;
  wire [                      NUM_CORES-1:0] fmap_empty;
  wire                                       remap_write;
  wire [                                2:0] remap_task;
  wire [                                2:0] remap_value;
  wire [                      NUM_CORES-1:0] entry_write;
  wire [                 NUM_CORES*PC_W-1:0] entry_value;
  wire [                   NUM_CORES*32-1:0] perf_reroutes;
  wire [                   NUM_CORES*32-1:0] perf_fallback;
  wire [                   NUM_CORES*32-1:0] perf_fallback_unmarked;
  wire [                      NUM_CORES-1:0] selftest_start;
  wire [                      NUM_CORES-1:0] selftest_busy;
  wire [                      NUM_CORES-1:0] selftest_done;
  wire [                      NUM_CORES-1:0] diag_done;
  wire [                   NUM_CORES*32-1:0] selftest_cycles;
  wire [                      NUM_CORES-1:0] guard_start;
  wire [                      NUM_CORES-1:0] guard_done;
  wire [                      NUM_CORES-1:0] guard_port_pass;
  wire [                      NUM_CORES-1:0] engine_start;
  wire [                    NUM_CORES*3-1:0] engine_target;
  wire [                   NUM_CORES*11-1:0] engine_length;
  wire [                      NUM_CORES-1:0] engine_kat_start;
  wire [                      NUM_CORES-1:0] engine_busy;
  wire [                      NUM_CORES-1:0] engine_done;
  wire [                      NUM_CORES-1:0] engine_error;
  wire [                      NUM_CORES-1:0] engine_progress;
  wire [                      NUM_CORES-1:0] engine_kat_done;
  wire [                      NUM_CORES-1:0] engine_kat_pass;
  wire [                   NUM_CORES*32-1:0] engine_marked;
  wire [                   NUM_CORES*32-1:0] engine_cycles;
  wire [                    NUM_CORES*4-1:0] defect_flags;
  wire [                    NUM_CORES*4-1:0] repair_status;
  wire [                      NUM_CORES-1:0] key_done;
  wire [                      NUM_CORES-1:0] repair_ctrl_selftest;
  wire [                      NUM_CORES-1:0] repair_ctrl_rebind;
  wire [                   NUM_CORES*11-1:0] rebind_length;
  wire [                                1:0] repair_cfg;
  wire [                               31:0] barrier_limit;
  wire [                               31:0] watchdog_limit;
  wire [                      NUM_PORTS-1:0] fw_refused;
  wire                                       boot_running;
  wire [                      NUM_CORES-1:0] rights_local;
  wire [                      NUM_CORES-1:0] rights_own_ptcm;
  wire [                      NUM_CORES-1:0] rights_master;
  wire [                      NUM_CORES-1:0] rights_host;
  wire [                      NUM_CORES-1:0] port_rights_host;
  wire [              NUM_CORES*CLIENTS-1:0] client_req_host;
  wire [                               31:0] fw_address;
  wire [                                4:0] fw_initiator;

  // clients of the repair ports: transfer controller, self-test unit, engine
  wire [              NUM_CORES*CLIENTS-1:0] client_req_valid;
  wire [              NUM_CORES*CLIENTS-1:0] client_req_ready;
  wire [           NUM_CORES*CLIENTS*AW-1:0] client_req_addr;
  wire [              NUM_CORES*CLIENTS-1:0] client_req_write;
  wire [           NUM_CORES*CLIENTS*LW-1:0] client_req_len;
  wire [              NUM_CORES*CLIENTS-1:0] client_req_last;
  wire [           NUM_CORES*CLIENTS*DW-1:0] client_req_wdata;
  wire [           NUM_CORES*CLIENTS*SW-1:0] client_req_wstrb;
  wire [              NUM_CORES*CLIENTS-1:0] client_rsp_valid;
  wire [              NUM_CORES*CLIENTS-1:0] client_rsp_ready;
  wire [           NUM_CORES*CLIENTS*DW-1:0] client_rsp_rdata;
  wire [            NUM_CORES*CLIENTS*2-1:0] client_rsp_err;
  wire [              NUM_CORES*CLIENTS-1:0] client_rsp_last;
  wire [                      NUM_CORES-1:0] repair_progress;
  wire [                      NUM_CORES-1:0] repair_axi_wait;

  wire [                      IRQ_LINES-1:0] irq_sync;
  wire                                       debug_capture;
  wire                                       debug_update;
  wire [                     DEBUG_DR_W-1:0] debug_shift_data;
  wire [                     DEBUG_DR_W-1:0] debug_capture_data;
  wire                                       debug_command_req;
  wire [                                3:0] debug_command_op;
  wire [                               31:0] debug_command_addr;
  wire [                               31:0] debug_command_data;
  wire                                       debug_command_ack;
  wire                                       debug_clock_ready;
  wire [                                3:0] debug_result_op;
  wire [                                1:0] debug_result_status;
  wire [                               31:0] debug_result_data;
  wire [                      NUM_CORES-1:0] debug_clock_halted;
  wire [                      NUM_CORES-1:0] coord_halt_req;
  wire                                       unused_signals;

  // cores and their transfer controllers
  genvar gk;
  generate
    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_core
      pg_core #(
          .CORE_ID  (gk),
          .NUM_UNITS(NUM_UNITS),
          .NUM_REGS (NUM_REGS),
          .UNIT_OPS (OPS[gk*CORE_OPS_W+:CORE_OPS_W]),
          .DUP_EPOCH(DUP_EPOCH)
      ) u_core (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .core_start            (core_start[gk]),
          .core_entry            (core_entry[gk*PC_W+:PC_W]),
          .core_vbase            (core_vbase[gk*PC_W+:PC_W]),
          .core_halt_req         (core_halt_req[gk]),
          .core_task_id          (core_task_id[gk*3+:3]),
          .core_running          (core_running[gk]),
          .core_halted           (core_halted[gk]),
          .core_exception        (core_exception[gk]),
          .core_epc              (core_epc[gk*PC_W+:PC_W]),
          .core_cause            (core_cause[gk*4+:4]),
          .irq_valid             (irq_offer_valid[gk]),
          .irq_source            (irq_offer_source[gk*SRC_W+:SRC_W]),
          .irq_take              (irq_take[gk]),
          .irq_take_source       (irq_take_source[gk*SRC_W+:SRC_W]),
          .dbg_resume            (dbg_resume[gk]),
          .dbg_step              (dbg_step[gk]),
          .dbg_bp_enable         (dbg_bp_enable[gk*BP+:BP]),
          .dbg_bp_addr           (dbg_bp_addr[gk*BP*PC_W+:BP*PC_W]),
          .dbg_halt_reason       (dbg_halt_reason[gk*2+:2]),
          .dbg_bp_hit            (dbg_bp_hit[gk*2+:2]),
          .dbg_pc                (dbg_pc[gk*PC_W+:PC_W]),
          .dbg_reg_valid         (dbg_reg_valid[gk]),
          .dbg_reg_write         (dbg_reg_write[gk]),
          .dbg_reg_space         (dbg_reg_space[gk*SPACE_W+:SPACE_W]),
          .dbg_reg_index         (dbg_reg_index[gk*6+:6]),
          .dbg_reg_wdata         (dbg_reg_wdata[gk*32+:32]),
          .dbg_reg_done          (dbg_reg_done[gk]),
          .dbg_reg_error         (dbg_reg_error[gk]),
          .dbg_reg_rdata         (dbg_reg_rdata[gk*32+:32]),
          .perf_cycles           (perf_cycles[gk*32+:32]),
          .perf_bundles          (perf_bundles[gk*32+:32]),
          .perf_interlock        (perf_interlock[gk*32+:32]),
          .perf_hold_bank        (perf_hold_bank[gk*32+:32]),
          .perf_hold_merge       (perf_hold_merge[gk*32+:32]),
          .perf_hold_remote      (perf_hold_remote[gk*32+:32]),
          .perf_hold_ext         (perf_hold_ext[gk*32+:32]),
          .ecc_count             (ecc_count[gk*32+:32]),
          .ecc_addr              (ecc_addr[gk*16+:16]),
          .ecc_uncorrectable     (ecc_uncorrectable[gk]),
          .bus_error             (bus_error[gk]),
          .dtcm_ready            (dtcm_ready[gk]),
          .fmap_op               (fmap_op[gk*NUM_UNITS*3+:NUM_UNITS*3]),
          .fmap_mux              (fmap_mux[gk*NUM_UNITS*2+:NUM_UNITS*2]),
          .fmap_path             (fmap_path[gk*NUM_UNITS*NUM_UNITS*4+:NUM_UNITS*NUM_UNITS*4]),
          .router_delay_only     (router_delay_only[gk]),
          .perf_reroutes         (perf_reroutes[gk*32+:32]),
          .perf_fallback         (perf_fallback[gk*32+:32]),
          .perf_fallback_unmarked(perf_fallback_unmarked[gk*32+:32]),
          .dup_ctrl              (dup_ctrl[gk*`PG_DUP_CTRL_W+:`PG_DUP_CTRL_W]),
          .dup_clear             (dup_clear[gk*`PG_DUP_CLEAR_W+:`PG_DUP_CLEAR_W]),
          .dup_status            (dup_status[gk*`PG_DUP_STATUS_W+:`PG_DUP_STATUS_W]),
          .dup_pairs             (dup_pairs[gk*32+:32]),
          .dup_mismatches        (dup_mismatches[gk*32+:32]),
          .dup_record            (dup_record[gk*32+:32]),
          .dup_suspect           (dup_suspect[gk*NUM_UNITS*3+:NUM_UNITS*3]),
          .dup_participants      (dup_participants[gk*NUM_UNITS*3+:NUM_UNITS*3]),
          .dup_event             (dup_event[gk]),
          .selftest_start        (selftest_start[gk]),
          .selftest_busy         (selftest_busy[gk]),
          .selftest_done         (selftest_done[gk]),
          .diag_done             (diag_done[gk]),
          .selftest_cycles       (selftest_cycles[gk*32+:32]),
          .guard_start           (guard_start[gk]),
          .guard_done            (guard_done[gk]),
          .guard_port_pass       (guard_port_pass[gk]),
          .m_test_req_valid      (client_req_valid[gk*CLIENTS+CLIENT_TEST]),
          .m_test_req_ready      (client_req_ready[gk*CLIENTS+CLIENT_TEST]),
          .m_test_req_addr       (client_req_addr[(gk*CLIENTS+CLIENT_TEST)*AW+:AW]),
          .m_test_req_write      (client_req_write[gk*CLIENTS+CLIENT_TEST]),
          .m_test_req_len        (client_req_len[(gk*CLIENTS+CLIENT_TEST)*LW+:LW]),
          .m_test_req_last       (client_req_last[gk*CLIENTS+CLIENT_TEST]),
          .m_test_req_wdata      (client_req_wdata[(gk*CLIENTS+CLIENT_TEST)*DW+:DW]),
          .m_test_req_wstrb      (client_req_wstrb[(gk*CLIENTS+CLIENT_TEST)*SW+:SW]),
          .m_test_rsp_valid      (client_rsp_valid[gk*CLIENTS+CLIENT_TEST]),
          .m_test_rsp_ready      (client_rsp_ready[gk*CLIENTS+CLIENT_TEST]),
          .m_test_rsp_rdata      (client_rsp_rdata[(gk*CLIENTS+CLIENT_TEST)*DW+:DW]),
          .m_test_rsp_err        (client_rsp_err[(gk*CLIENTS+CLIENT_TEST)*2+:2]),
          .m_test_rsp_last       (client_rsp_last[gk*CLIENTS+CLIENT_TEST]),
          .m_rmt_req_valid       (init_req_valid[gk]),
          .m_rmt_req_ready       (init_req_ready[gk]),
          .m_rmt_req_addr        (init_req_addr[gk*AW+:AW]),
          .m_rmt_req_write       (init_req_write[gk]),
          .m_rmt_req_len         (init_req_len[gk*LW+:LW]),
          .m_rmt_req_last        (init_req_last[gk]),
          .m_rmt_req_wdata       (init_req_wdata[gk*DW+:DW]),
          .m_rmt_req_wstrb       (init_req_wstrb[gk*SW+:SW]),
          .m_rmt_rsp_valid       (init_rsp_valid[gk]),
          .m_rmt_rsp_ready       (init_rsp_ready[gk]),
          .m_rmt_rsp_rdata       (init_rsp_rdata[gk*DW+:DW]),
          .m_rmt_rsp_err         (init_rsp_err[gk*2+:2]),
          .m_rmt_rsp_last        (init_rsp_last[gk]),
          .s_dtcm_req_valid      (tgt_req_valid[gk]),
          .s_dtcm_req_ready      (tgt_req_ready[gk]),
          .s_dtcm_req_addr       (tgt_req_addr[gk*AW+:AW]),
          .s_dtcm_req_write      (tgt_req_write[gk]),
          .s_dtcm_req_len        (tgt_req_len[gk*LW+:LW]),
          .s_dtcm_req_last       (tgt_req_last[gk]),
          .s_dtcm_req_wdata      (tgt_req_wdata[gk*DW+:DW]),
          .s_dtcm_req_wstrb      (tgt_req_wstrb[gk*SW+:SW]),
          .s_dtcm_rsp_valid      (tgt_rsp_valid[gk]),
          .s_dtcm_rsp_ready      (tgt_rsp_ready[gk]),
          .s_dtcm_rsp_rdata      (tgt_rsp_rdata[gk*DW+:DW]),
          .s_dtcm_rsp_err        (tgt_rsp_err[gk*2+:2]),
          .s_dtcm_rsp_last       (tgt_rsp_last[gk]),
          .s_ptcm_req_valid      (tgt_req_valid[NUM_CORES+gk]),
          .s_ptcm_req_ready      (tgt_req_ready[NUM_CORES+gk]),
          .s_ptcm_req_addr       (tgt_req_addr[(NUM_CORES+gk)*AW+:AW]),
          .s_ptcm_req_write      (tgt_req_write[NUM_CORES+gk]),
          .s_ptcm_req_len        (tgt_req_len[(NUM_CORES+gk)*LW+:LW]),
          .s_ptcm_req_last       (tgt_req_last[NUM_CORES+gk]),
          .s_ptcm_req_wdata      (tgt_req_wdata[(NUM_CORES+gk)*DW+:DW]),
          .s_ptcm_req_wstrb      (tgt_req_wstrb[(NUM_CORES+gk)*SW+:SW]),
          .s_ptcm_rsp_valid      (tgt_rsp_valid[NUM_CORES+gk]),
          .s_ptcm_rsp_ready      (tgt_rsp_ready[NUM_CORES+gk]),
          .s_ptcm_rsp_rdata      (tgt_rsp_rdata[(NUM_CORES+gk)*DW+:DW]),
          .s_ptcm_rsp_err        (tgt_rsp_err[(NUM_CORES+gk)*2+:2]),
          .s_ptcm_rsp_last       (tgt_rsp_last[NUM_CORES+gk])
      );

      pg_xfer u_xfer (
          .clk               (clk),
          .rst_n             (rst_n),
          .chain_descriptor  (xfer_descriptor[gk*AW+:AW]),
          .chain_start       (xfer_start[gk]),
          .direct_valid      (xfer_direct_valid[gk]),
          .direct_ready      (xfer_direct_ready[gk]),
          .direct_source     (xfer_direct_source[gk*AW+:AW]),
          .direct_destination(xfer_direct_destination[gk*AW+:AW]),
          .direct_length     (xfer_direct_length[gk*32+:32]),
          .abort             (xfer_abort[gk]),
          .status_busy       (xfer_busy[gk]),
          .status_done       (xfer_done[gk]),
          .status_error      (xfer_error[gk]),
          .status_aborted    (xfer_status_aborted[gk]),
          .status_code       (xfer_code[gk*2+:2]),
          .error_address     (xfer_error_address[gk*AW+:AW]),
          .event_done        (xfer_event_done[gk]),
          .event_error       (xfer_event_error[gk]),
          .event_aborted     (xfer_aborted[gk]),
          .chain_mode        (xfer_chain_mode[gk]),
          .m_req_valid       (client_req_valid[gk*CLIENTS+CLIENT_XFER]),
          .m_req_ready       (client_req_ready[gk*CLIENTS+CLIENT_XFER]),
          .m_req_addr        (client_req_addr[(gk*CLIENTS+CLIENT_XFER)*AW+:AW]),
          .m_req_write       (client_req_write[gk*CLIENTS+CLIENT_XFER]),
          .m_req_len         (client_req_len[(gk*CLIENTS+CLIENT_XFER)*LW+:LW]),
          .m_req_last        (client_req_last[gk*CLIENTS+CLIENT_XFER]),
          .m_req_wdata       (client_req_wdata[(gk*CLIENTS+CLIENT_XFER)*DW+:DW]),
          .m_req_wstrb       (client_req_wstrb[(gk*CLIENTS+CLIENT_XFER)*SW+:SW]),
          .m_rsp_valid       (client_rsp_valid[gk*CLIENTS+CLIENT_XFER]),
          .m_rsp_ready       (client_rsp_ready[gk*CLIENTS+CLIENT_XFER]),
          .m_rsp_rdata       (client_rsp_rdata[(gk*CLIENTS+CLIENT_XFER)*DW+:DW]),
          .m_rsp_err         (client_rsp_err[(gk*CLIENTS+CLIENT_XFER)*2+:2]),
          .m_rsp_last        (client_rsp_last[gk*CLIENTS+CLIENT_XFER])
      );

      pg_engine #(
          .CORE_ID  (gk),
          .NUM_CORES(NUM_CORES),
          .NUM_UNITS(NUM_UNITS),
          .NUM_REGS (NUM_REGS),
          .UNIT_OPS (OPS)
      ) u_engine (
          .clk        (clk),
          .rst_n      (rst_n),
          .start      (engine_start[gk]),
          .target     (engine_target[gk*3+:3]),
          .length     (engine_length[gk*11+:11]),
          .busy       (engine_busy[gk]),
          .done       (engine_done[gk]),
          .error      (engine_error[gk]),
          .progress   (engine_progress[gk]),
          .marked     (engine_marked[gk*32+:32]),
          .cycles     (engine_cycles[gk*32+:32]),
          .kat_start  (engine_kat_start[gk]),
          .kat_done   (engine_kat_done[gk]),
          .kat_pass   (engine_kat_pass[gk]),
          .m_req_valid(client_req_valid[gk*CLIENTS+CLIENT_ENGINE]),
          .m_req_ready(client_req_ready[gk*CLIENTS+CLIENT_ENGINE]),
          .m_req_addr (client_req_addr[(gk*CLIENTS+CLIENT_ENGINE)*AW+:AW]),
          .m_req_write(client_req_write[gk*CLIENTS+CLIENT_ENGINE]),
          .m_req_len  (client_req_len[(gk*CLIENTS+CLIENT_ENGINE)*LW+:LW]),
          .m_req_last (client_req_last[gk*CLIENTS+CLIENT_ENGINE]),
          .m_req_wdata(client_req_wdata[(gk*CLIENTS+CLIENT_ENGINE)*DW+:DW]),
          .m_req_wstrb(client_req_wstrb[(gk*CLIENTS+CLIENT_ENGINE)*SW+:SW]),
          .m_rsp_valid(client_rsp_valid[gk*CLIENTS+CLIENT_ENGINE]),
          .m_rsp_ready(client_rsp_ready[gk*CLIENTS+CLIENT_ENGINE]),
          .m_rsp_rdata(client_rsp_rdata[(gk*CLIENTS+CLIENT_ENGINE)*DW+:DW]),
          .m_rsp_err  (client_rsp_err[(gk*CLIENTS+CLIENT_ENGINE)*2+:2]),
          .m_rsp_last (client_rsp_last[gk*CLIENTS+CLIENT_ENGINE])
      );

      // A chain started through XFER_k CTRL and a rebinding started through REPAIR_CTRL carry the
      // host's rights, and only on their own requests. The self-test never does.
      assign client_req_host[gk*CLIENTS+CLIENT_XFER]   = xfer_chain_mode[gk] && xfer_busy[gk];
      assign client_req_host[gk*CLIENTS+CLIENT_TEST]   = 1'b0;
      assign client_req_host[gk*CLIENTS+CLIENT_ENGINE] = rights_host[gk];

      pg_repair_port #(
          .NUM_CLIENTS(CLIENTS)
      ) u_repair_port (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_req_valid(client_req_valid[gk*CLIENTS+:CLIENTS]),
          .s_req_ready(client_req_ready[gk*CLIENTS+:CLIENTS]),
          .s_req_addr (client_req_addr[gk*CLIENTS*AW+:CLIENTS*AW]),
          .s_req_write(client_req_write[gk*CLIENTS+:CLIENTS]),
          .s_req_len  (client_req_len[gk*CLIENTS*LW+:CLIENTS*LW]),
          .s_req_last (client_req_last[gk*CLIENTS+:CLIENTS]),
          .s_req_wdata(client_req_wdata[gk*CLIENTS*DW+:CLIENTS*DW]),
          .s_req_wstrb(client_req_wstrb[gk*CLIENTS*SW+:CLIENTS*SW]),
          .s_req_host (client_req_host[gk*CLIENTS+:CLIENTS]),
          .s_rsp_valid(client_rsp_valid[gk*CLIENTS+:CLIENTS]),
          .s_rsp_ready(client_rsp_ready[gk*CLIENTS+:CLIENTS]),
          .s_rsp_rdata(client_rsp_rdata[gk*CLIENTS*DW+:CLIENTS*DW]),
          .s_rsp_err  (client_rsp_err[gk*CLIENTS*2+:CLIENTS*2]),
          .s_rsp_last (client_rsp_last[gk*CLIENTS+:CLIENTS]),
          .m_req_valid(init_req_valid[NUM_CORES+gk]),
          .m_req_ready(init_req_ready[NUM_CORES+gk]),
          .m_req_addr (init_req_addr[(NUM_CORES+gk)*AW+:AW]),
          .m_req_write(init_req_write[NUM_CORES+gk]),
          .m_req_len  (init_req_len[(NUM_CORES+gk)*LW+:LW]),
          .m_req_last (init_req_last[NUM_CORES+gk]),
          .m_req_wdata(init_req_wdata[(NUM_CORES+gk)*DW+:DW]),
          .m_req_wstrb(init_req_wstrb[(NUM_CORES+gk)*SW+:SW]),
          .m_req_host (port_rights_host[gk]),
          .m_rsp_valid(init_rsp_valid[NUM_CORES+gk]),
          .m_rsp_ready(init_rsp_ready[NUM_CORES+gk]),
          .m_rsp_rdata(init_rsp_rdata[(NUM_CORES+gk)*DW+:DW]),
          .m_rsp_err  (init_rsp_err[(NUM_CORES+gk)*2+:2]),
          .m_rsp_last (init_rsp_last[NUM_CORES+gk]),
          .axi_wait   (repair_axi_wait[gk]),
          .progress   (repair_progress[gk])
      );
    end
  endgenerate


  pg_xbar #(
      .NUM_CORES(NUM_CORES)
  ) u_xbar (
      .clk            (clk),
      .rst_n          (rst_n),
      .remap_core     (remap_core),
      .remap_tasks    (num_tasks),
      .boot_running   (boot_running),
      .core_halted    (core_halted),
      .rights_local   (rights_local),
      .rights_own_ptcm(rights_own_ptcm),
      .rights_master  (rights_master),
      .rights_host    (port_rights_host),
      .fw_refused     (fw_refused),
      .fw_address     (fw_address),
      .fw_initiator   (fw_initiator),
      .s_req_valid    (init_req_valid),
      .s_req_ready    (init_req_ready),
      .s_req_addr     (init_req_addr),
      .s_req_write    (init_req_write),
      .s_req_len      (init_req_len),
      .s_req_last     (init_req_last),
      .s_req_wdata    (init_req_wdata),
      .s_req_wstrb    (init_req_wstrb),
      .s_rsp_valid    (init_rsp_valid),
      .s_rsp_ready    (init_rsp_ready),
      .s_rsp_rdata    (init_rsp_rdata),
      .s_rsp_err      (init_rsp_err),
      .s_rsp_last     (init_rsp_last),
      .m_req_valid    (tgt_req_valid),
      .m_req_ready    (tgt_req_ready),
      .m_req_addr     (tgt_req_addr),
      .m_req_write    (tgt_req_write),
      .m_req_len      (tgt_req_len),
      .m_req_last     (tgt_req_last),
      .m_req_wdata    (tgt_req_wdata),
      .m_req_wstrb    (tgt_req_wstrb),
      .m_rsp_valid    (tgt_rsp_valid),
      .m_rsp_ready    (tgt_rsp_ready),
      .m_rsp_rdata    (tgt_rsp_rdata),
      .m_rsp_err      (tgt_rsp_err),
      .m_rsp_last     (tgt_rsp_last),
      .m_req_id       (tgt_req_id),
      .m_axi_rsp_id   (axi_rsp_id)
  );

  pg_axi_mgr #(
      .NUM_CORES(NUM_CORES)
  ) u_axi_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (tgt_req_valid[PORT_AXI]),
      .s_req_ready  (tgt_req_ready[PORT_AXI]),
      .s_req_addr   (tgt_req_addr[PORT_AXI*AW+:AW]),
      .s_req_write  (tgt_req_write[PORT_AXI]),
      .s_req_len    (tgt_req_len[PORT_AXI*LW+:LW]),
      .s_req_last   (tgt_req_last[PORT_AXI]),
      .s_req_wdata  (tgt_req_wdata[PORT_AXI*DW+:DW]),
      .s_req_wstrb  (tgt_req_wstrb[PORT_AXI*SW+:SW]),
      .s_rsp_valid  (tgt_rsp_valid[PORT_AXI]),
      .s_rsp_ready  (tgt_rsp_ready[PORT_AXI]),
      .s_rsp_rdata  (tgt_rsp_rdata[PORT_AXI*DW+:DW]),
      .s_rsp_err    (tgt_rsp_err[PORT_AXI*2+:2]),
      .s_rsp_last   (tgt_rsp_last[PORT_AXI]),
      .s_req_id     (tgt_req_id[PORT_AXI*IW+:IW]),
      .s_rsp_id     (axi_rsp_id),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .repair_wait  (repair_axi_wait)
  );

  pg_host u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .win_base       (win_base),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr (fetch_req_addr),
      .fetch_req_len  (fetch_req_len),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_rdata(fetch_rsp_rdata),
      .fetch_rsp_err  (fetch_rsp_err),
      .fetch_rsp_last (fetch_rsp_last),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_addr  (host_req_addr),
      .host_req_write (host_req_write),
      .host_req_wdata (host_req_wdata),
      .host_req_wstrb (host_req_wstrb),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_rdata (host_rsp_rdata),
      .host_rsp_err   (host_rsp_err),
      .m_req_valid    (init_req_valid[PORT_HOST]),
      .m_req_ready    (init_req_ready[PORT_HOST]),
      .m_req_addr     (init_req_addr[PORT_HOST*AW+:AW]),
      .m_req_write    (init_req_write[PORT_HOST]),
      .m_req_len      (init_req_len[PORT_HOST*LW+:LW]),
      .m_req_last     (init_req_last[PORT_HOST]),
      .m_req_wdata    (init_req_wdata[PORT_HOST*DW+:DW]),
      .m_req_wstrb    (init_req_wstrb[PORT_HOST*SW+:SW]),
      .m_rsp_valid    (init_rsp_valid[PORT_HOST]),
      .m_rsp_ready    (init_rsp_ready[PORT_HOST]),
      .m_rsp_rdata    (init_rsp_rdata[PORT_HOST*DW+:DW]),
      .m_rsp_err      (init_rsp_err[PORT_HOST*2+:2]),
      .m_rsp_last     (init_rsp_last[PORT_HOST])
  );

  pg_regs #(
      .NUM_CORES(NUM_CORES),
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS (NUM_REGS),
      .IRQ_LINES(IRQ_LINES),
      .UNIT_OPS (OPS)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req_valid        (host_req_valid),
      .host_req_ready        (host_req_ready),
      .host_req_addr         (host_req_addr),
      .host_req_write        (host_req_write),
      .host_req_wdata        (host_req_wdata),
      .host_req_wstrb        (host_req_wstrb),
      .host_rsp_valid        (host_rsp_valid),
      .host_rsp_rdata        (host_rsp_rdata),
      .host_rsp_err          (host_rsp_err),
      .s_req_valid           (tgt_req_valid[PORT_REGS]),
      .s_req_ready           (tgt_req_ready[PORT_REGS]),
      .s_req_addr            (tgt_req_addr[PORT_REGS*AW+:AW]),
      .s_req_write           (tgt_req_write[PORT_REGS]),
      .s_req_len             (tgt_req_len[PORT_REGS*LW+:LW]),
      .s_req_last            (tgt_req_last[PORT_REGS]),
      .s_req_wdata           (tgt_req_wdata[PORT_REGS*DW+:DW]),
      .s_req_wstrb           (tgt_req_wstrb[PORT_REGS*SW+:SW]),
      .s_rsp_valid           (tgt_rsp_valid[PORT_REGS]),
      .s_rsp_ready           (tgt_rsp_ready[PORT_REGS]),
      .s_rsp_rdata           (tgt_rsp_rdata[PORT_REGS*DW+:DW]),
      .s_rsp_err             (tgt_rsp_err[PORT_REGS*2+:2]),
      .s_rsp_last            (tgt_rsp_last[PORT_REGS]),
      .s_req_id              (tgt_req_id[PORT_REGS*IW+:IW]),
      .boot_table_addr       (boot_table_addr),
      .boot_request          (boot_request),
      .fetch_request         (fetch_request),
      .boot_table            (boot_table),
      .num_tasks             (num_tasks),
      .win_base              (win_base),
      .task_words            (task_words),
      .remap_core            (remap_core),
      .num_tasks_write       (num_tasks_write),
      .num_tasks_value       (num_tasks_value),
      .table_write           (table_write),
      .table_write_beat      (table_write_beat),
      .table_write_data      (table_write_data),
      .task_state            (task_state),
      .coord_status          (coord_status),
      .boot_busy             (boot_busy),
      .boot_done             (boot_done),
      .boot_error            (boot_error),
      .tasks_ended           (tasks_ended),
      .boot_cycles           (boot_cycles),
      .core_state            (core_state),
      .core_start_request    (core_start_request),
      .core_halt_request     (core_halt_request),
      .core_entry            (core_entry_value),
      .core_vbase            (core_vbase),
      .core_running          (core_running),
      .core_halted           (core_halted),
      .core_epc              (core_epc),
      .core_cause            (core_cause),
      .perf_cycles           (perf_cycles),
      .perf_bundles          (perf_bundles),
      .perf_interlock        (perf_interlock),
      .perf_hold_bank        (perf_hold_bank),
      .perf_hold_merge       (perf_hold_merge),
      .perf_hold_remote      (perf_hold_remote),
      .perf_hold_ext         (perf_hold_ext),
      .ecc_count             (ecc_count),
      .ecc_addr              (ecc_addr),
      .ecc_uncorrectable     (ecc_uncorrectable),
      .bus_error             (bus_error),
      .xfer_descriptor       (xfer_descriptor),
      .xfer_start            (xfer_start),
      .xfer_busy             (xfer_busy),
      .xfer_done             (xfer_done),
      .xfer_error            (xfer_error),
      .xfer_status_aborted   (xfer_status_aborted),
      .xfer_code             (xfer_code),
      .xfer_error_address    (xfer_error_address),
      .fmap_op               (fmap_op),
      .fmap_mux              (fmap_mux),
      .fmap_path             (fmap_path),
      .router_delay_only     (router_delay_only),
      .class_healthy         (class_healthy),
      .fmap_empty            (fmap_empty),
      .remap_write           (remap_write),
      .remap_task            (remap_task),
      .remap_value           (remap_value),
      .entry_write           (entry_write),
      .entry_value           (entry_value),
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
      .boot_running          (boot_running),
      .fw_refused            (fw_refused),
      .fw_address            (fw_address),
      .fw_initiator          (fw_initiator),
      .fw_event              (fw_event),
      .irq_access_beat       (irq_access_beat),
      .irq_write_enable      (irq_write_enable),
      .irq_write_data        (irq_write_data),
      .irq_write_strobe      (irq_write_strobe),
      .irq_read_data         (irq_read_data),
      .irq_status_bits       (irq_status_bits),
      .irq_enable_bits       (irq_enable_bits),
      .dup_ctrl              (dup_ctrl),
      .dup_clear             (dup_clear),
      .dup_status            (dup_status),
      .dup_pairs             (dup_pairs),
      .dup_mismatches        (dup_mismatches),
      .dup_record            (dup_record),
      .dup_suspect           (dup_suspect),
      .dup_participants      (dup_participants)
  );

  pg_coord #(
      .NUM_CORES(NUM_CORES),
      .NUM_UNITS(NUM_UNITS),
      .UNIT_OPS (OPS)
  ) u_coord (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .boot_auto              (boot_auto),
      .boot_request           (boot_request),
      .fetch_request          (fetch_request),
      .core_start_request     (core_start_request),
      .core_halt_request      (core_halt_request),
      .core_entry_value       (core_entry_value),
      .boot_table             (boot_table),
      .num_tasks              (num_tasks),
      .task_words             (task_words),
      .remap_core             (remap_core),
      .num_tasks_write        (num_tasks_write),
      .num_tasks_value        (num_tasks_value),
      .table_write            (table_write),
      .table_write_beat       (table_write_beat),
      .table_write_data       (table_write_data),
      .boot_busy              (boot_busy),
      .boot_done              (boot_done),
      .boot_error             (boot_error),
      .tasks_ended            (tasks_ended),
      .boot_cycles            (boot_cycles),
      .core_state             (core_state),
      .task_state             (task_state),
      .coord_status           (coord_status),
      .event_boot_done        (event_boot_done),
      .event_boot_error       (event_boot_error),
      .event_tasks_ended      (event_tasks_ended),
      .fetch_req_valid        (fetch_req_valid),
      .fetch_req_ready        (fetch_req_ready),
      .fetch_req_addr         (fetch_req_addr),
      .fetch_req_len          (fetch_req_len),
      .fetch_rsp_valid        (fetch_rsp_valid),
      .fetch_rsp_rdata        (fetch_rsp_rdata),
      .fetch_rsp_err          (fetch_rsp_err),
      .fetch_rsp_last         (fetch_rsp_last),
      .dtcm_ready             (dtcm_ready),
      .core_running           (core_running),
      .core_halted            (core_halted),
      .core_exception         (core_exception),
      .core_cause             (core_cause),
      .core_start             (core_start),
      .core_entry             (core_entry),
      .core_halt_req          (coord_halt_req),
      .core_task_id           (core_task_id),
      .xfer_direct_valid      (xfer_direct_valid),
      .xfer_direct_ready      (xfer_direct_ready),
      .xfer_direct_source     (xfer_direct_source),
      .xfer_direct_destination(xfer_direct_destination),
      .xfer_direct_length     (xfer_direct_length),
      .xfer_event_done        (xfer_event_done),
      .xfer_event_error       (xfer_event_error),
      .xfer_abort             (xfer_abort),
      .xfer_aborted           (xfer_aborted),
      .selftest_start         (selftest_start),
      .guard_start            (guard_start),
      .selftest_done          (selftest_done),
      .diag_done              (diag_done),
      .guard_done             (guard_done),
      .guard_port_pass        (guard_port_pass),
      .engine_start           (engine_start),
      .engine_target          (engine_target),
      .engine_length          (engine_length),
      .engine_kat_start       (engine_kat_start),
      .engine_busy            (engine_busy),
      .engine_done            (engine_done),
      .engine_error           (engine_error),
      .engine_progress        (engine_progress),
      .engine_kat_done        (engine_kat_done),
      .engine_kat_pass        (engine_kat_pass),
      .repair_progress        (repair_progress),
      .repair_cfg             (repair_cfg),
      .barrier_limit          (barrier_limit),
      .watchdog_limit         (watchdog_limit),
      .class_healthy          (class_healthy),
      .fmap_empty             (fmap_empty),
      .key_done               (key_done),
      .repair_ctrl_selftest   (repair_ctrl_selftest),
      .repair_ctrl_rebind     (repair_ctrl_rebind),
      .rebind_length          (rebind_length),
      .defect_flags           (defect_flags),
      .repair_status          (repair_status),
      .host_run               (host_run),
      .debug_hold             (debug_hold),
      .remap_write            (remap_write),
      .remap_task             (remap_task),
      .remap_value            (remap_value),
      .entry_write            (entry_write),
      .entry_value            (entry_value),
      .boot_running           (boot_running),
      .rights_local           (rights_local),
      .rights_own_ptcm        (rights_own_ptcm),
      .rights_master          (rights_master),
      .rights_host            (rights_host)
  );

  // interrupt lines
  pg_sync #(
      .WIDTH(IRQ_LINES)
  ) u_irq_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(irq_in),
      .sync_out(irq_sync)
  );

  // test access port and the TCK side of the debug module
  pg_tap #(
      .DEBUG_DR_W(DEBUG_DR_W)
  ) u_tap (
      .jtag_tck        (jtag_tck),
      .jtag_trst_n     (jtag_trst_n),
      .jtag_tms        (jtag_tms),
      .jtag_tdi        (jtag_tdi),
      .jtag_tdo        (jtag_tdo),
      .dbg_capture     (debug_capture),
      .dbg_update      (debug_update),
      .dbg_capture_data(debug_capture_data),
      .dbg_shift_data  (debug_shift_data)
  );

  // interrupt controller
  pg_irq #(
      .NUM_CORES(NUM_CORES),
      .IRQ_LINES(IRQ_LINES)
  ) u_irq (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_beat      (irq_access_beat),
      .write_enable     (irq_write_enable),
      .write_data       (irq_write_data),
      .write_strobe     (irq_write_strobe),
      .read_data        (irq_read_data),
      .status_bits      (irq_status_bits),
      .enable_bits      (irq_enable_bits),
      .irq_lines        (irq_sync),
      .event_boot_done  (event_boot_done),
      .event_boot_error (event_boot_error),
      .event_tasks_ended(event_tasks_ended),
      .core_exception   (core_exception),
      .ecc_uncorrectable(ecc_uncorrectable),
      .bus_error        (bus_error),
      .xfer_event_done  (xfer_event_done),
      .xfer_event_error (xfer_event_error),
      .xfer_chain       (xfer_chain_mode),
      .fw_event         (fw_event),
      .dup_event        (dup_event),
      .remap_core       (remap_core),
      .core_running     (core_running),
      .irq_offer_valid  (irq_offer_valid),
      .irq_offer_source (irq_offer_source),
      .irq_take         (irq_take),
      .irq_take_source  (irq_take_source),
      .irq_host         (irq_host)
  );

  pg_debug_tck #(
      .NUM_CORES(NUM_CORES)
  ) u_debug_tck (
      .jtag_tck        (jtag_tck),
      .jtag_trst_n     (jtag_trst_n),
      .dbg_capture     (debug_capture),
      .dbg_update      (debug_update),
      .dbg_shift_data  (debug_shift_data),
      .dbg_capture_data(debug_capture_data),
      .command_req     (debug_command_req),
      .command_op      (debug_command_op),
      .command_addr    (debug_command_addr),
      .command_data    (debug_command_data),
      .command_ack     (debug_command_ack),
      .clock_ready     (debug_clock_ready),
      .result_op       (debug_result_op),
      .result_status   (debug_result_status),
      .result_data     (debug_result_data),
      .clock_halted    (debug_clock_halted)
  );

  // debug module, clk side
  pg_debug #(
      .NUM_CORES(NUM_CORES)
  ) u_debug (
      .clk            (clk),
      .rst_n          (rst_n),
      .jtag_trst_n    (jtag_trst_n),
      .command_req    (debug_command_req),
      .command_op     (debug_command_op),
      .command_addr   (debug_command_addr),
      .command_data   (debug_command_data),
      .command_ack    (debug_command_ack),
      .clock_ready    (debug_clock_ready),
      .result_op      (debug_result_op),
      .result_status  (debug_result_status),
      .result_data    (debug_result_data),
      .clock_halted   (debug_clock_halted),
      .boot_running   (boot_running),
      .core_state     (core_state),
      .core_running   (core_running),
      .core_halted    (core_halted),
      .host_run       (host_run),
      .debug_hold     (debug_hold),
      .dbg_halt_req   (dbg_halt_req),
      .dbg_resume     (dbg_resume),
      .dbg_step       (dbg_step),
      .dbg_bp_enable  (dbg_bp_enable),
      .dbg_bp_addr    (dbg_bp_addr),
      .dbg_halt_reason(dbg_halt_reason),
      .dbg_bp_hit     (dbg_bp_hit),
      .dbg_pc         (dbg_pc),
      .dbg_reg_valid  (dbg_reg_valid),
      .dbg_reg_write  (dbg_reg_write),
      .dbg_reg_space  (dbg_reg_space),
      .dbg_reg_index  (dbg_reg_index),
      .dbg_reg_wdata  (dbg_reg_wdata),
      .dbg_reg_done   (dbg_reg_done),
      .dbg_reg_error  (dbg_reg_error),
      .dbg_reg_rdata  (dbg_reg_rdata),
      .m_req_valid    (init_req_valid[PORT_DEBUG]),
      .m_req_ready    (init_req_ready[PORT_DEBUG]),
      .m_req_addr     (init_req_addr[PORT_DEBUG*AW+:AW]),
      .m_req_write    (init_req_write[PORT_DEBUG]),
      .m_req_len      (init_req_len[PORT_DEBUG*LW+:LW]),
      .m_req_last     (init_req_last[PORT_DEBUG]),
      .m_req_wdata    (init_req_wdata[PORT_DEBUG*DW+:DW]),
      .m_req_wstrb    (init_req_wstrb[PORT_DEBUG*SW+:SW]),
      .m_rsp_valid    (init_rsp_valid[PORT_DEBUG]),
      .m_rsp_ready    (init_rsp_ready[PORT_DEBUG]),
      .m_rsp_rdata    (init_rsp_rdata[PORT_DEBUG*DW+:DW]),
      .m_rsp_err      (init_rsp_err[PORT_DEBUG*2+:2]),
      .m_rsp_last     (init_rsp_last[PORT_DEBUG])
  );

  // halt requests of the register block and the debug module
  assign core_halt_req  = coord_halt_req | dbg_halt_req;

  // signals with no consumer in this build
  assign unused_signals = ^{tgt_req_id[0+:PORT_AXI*IW], selftest_busy};

endmodule
