`include "pg_defs.vh"

module pg_firewall #(
    parameter NUM_CORES = 4,
    parameter INDEX = 0,
    parameter NUM_TARGETS = 2 * NUM_CORES + 2
) (
    input  wire [   `PG_BUS_AW-1:0] addr,
    input  wire                     write,
    input  wire [`PG_BUS_LEN_W-1:0] len,
    input  wire [   `PG_BUS_SW-1:0] wstrb,
    input  wire [  NUM_TARGETS-1:0] target,
    input  wire                     boot_running,
    input  wire [    NUM_CORES-1:0] core_halted,
    input  wire [    NUM_CORES-1:0] rights_local,
    input  wire [    NUM_CORES-1:0] rights_own_ptcm,
    input  wire [    NUM_CORES-1:0] rights_master,
    input  wire [    NUM_CORES-1:0] rights_host,
    output wire                     refused
);

  localparam NC = NUM_CORES;
  localparam IS_LSU = (INDEX < NC);
  localparam IS_REPAIR = (INDEX >= NC) && (INDEX < 2 * NC);
  localparam PORT_CORE = INDEX % NC;
  localparam AXI_TARGET = 2 * NC;
  localparam REG_TARGET = 2 * NC + 1;

  // register classes
  localparam CLASS_W = 3;
  localparam [CLASS_W-1:0] CLASS_FREE = 3'd0;
  localparam [CLASS_W-1:0] CLASS_HOST = 3'd1;
  localparam [CLASS_W-1:0] CLASS_BOOT = 3'd2;
  localparam [CLASS_W-1:0] CLASS_HALTED = 3'd3;
  localparam [CLASS_W-1:0] CLASS_FMAP = 3'd4;
  localparam [CLASS_W-1:0] CLASS_KEY = 3'd5;

  // the record occupies beats 0xFF0 to 0xFFF of a data TCM
  localparam [15:0] DEFECT_BASE = `PG_DEFECT_BASE;
  localparam [12:0] RECORD_BEAT = {1'b0, DEFECT_BASE[15:4]};

  // register block layout, eight blocks of each kind whatever NUM_CORES
  localparam BLOCKS = 8;
  localparam [15:0] TASK_END = `PG_REG_TASK_BASE + BLOCKS * `PG_REG_TASK_STRIDE;
  localparam [15:0] REMAP_END = `PG_REG_REMAP_BASE + BLOCKS * 4;
  localparam [15:0] ROUTE_END = `PG_REG_IRQ_ROUTE + `PG_IRQ_SOURCES * 4;
  localparam [15:0] CORE_END = `PG_REG_CORE_BASE + BLOCKS * `PG_REG_CORE_STRIDE;
  localparam [15:0] XFER_END = `PG_REG_XFER_BASE + BLOCKS * `PG_REG_XFER_STRIDE;
  localparam [15:0] REPAIR_END = `PG_REG_REPAIR_BASE + BLOCKS * `PG_REG_REPAIR_STRIDE;
  localparam CORE_SHIFT = $clog2(`PG_REG_CORE_STRIDE);
  localparam XFER_SHIFT = $clog2(`PG_REG_XFER_STRIDE);
  localparam REPAIR_SHIFT = $clog2(`PG_REG_REPAIR_STRIDE);
  localparam [15:0] CORE_BASE = `PG_REG_CORE_BASE;
  localparam [15:0] XFER_BASE = `PG_REG_XFER_BASE;
  localparam [15:0] REPAIR_BASE = `PG_REG_REPAIR_BASE;
  localparam [7:0] FMAP_END = `PG_REP_FMAP_PATH + BLOCKS * 4;
  localparam [7:0] FMAP_LAST_BEAT = (FMAP_END - 8'd1) >> 4;

  // register of a word offset, its class and the core it belongs to
  function [CLASS_W+2:0] word_class;
    input [13:0] word;
    reg [15:0] offset;
    reg [CORE_SHIFT+2:0] core_relative;
    reg [XFER_SHIFT+2:0] xfer_relative;
    reg [REPAIR_SHIFT+2:0] repair_relative;
    reg [CLASS_W-1:0] kind;
    reg [2:0] owner;
    begin
      offset = {word, 2'b00};
      kind   = CLASS_FREE;
      owner  = 3'd0;
      case (offset)
        `PG_REG_CTRL, `PG_REG_IRQ_STATUS, `PG_REG_IRQ_ENABLE: kind = CLASS_HOST;
        `PG_REG_WIN_BASE, `PG_REG_FW_INFO, `PG_REG_IRQ_PENDING: kind = CLASS_HOST;
        `PG_REG_BOOT_TABLE, `PG_REG_NUM_TASKS, `PG_REG_REPAIR_CFG: kind = CLASS_BOOT;
        `PG_REG_BARRIER_LIMIT, `PG_REG_WATCHDOG_LIMIT: kind = CLASS_BOOT;
        default: kind = CLASS_FREE;
      endcase

      if ((offset >= `PG_REG_TASK_BASE) && (offset < TASK_END)) begin
        kind = CLASS_BOOT;
      end
      if ((offset >= `PG_REG_REMAP_BASE) && (offset < REMAP_END)) begin
        kind = CLASS_BOOT;
      end
      if ((offset >= `PG_REG_IRQ_ROUTE) && (offset < ROUTE_END)) begin
        kind = CLASS_HOST;
      end

      if ((offset >= `PG_REG_CORE_BASE) && (offset < CORE_END)) begin
        core_relative = offset[CORE_SHIFT+2:0] - CORE_BASE[CORE_SHIFT+2:0];
        owner = core_relative[CORE_SHIFT+:3];
        case (core_relative[CORE_SHIFT-1:0])
          `PG_CORE_CTRL, `PG_CORE_ENTRY: kind = CLASS_BOOT;
          `PG_CORE_VBASE, `PG_CORE_ECC_STATUS: kind = CLASS_HOST;
          default: kind = CLASS_FREE;
        endcase
      end

      if ((offset >= `PG_REG_XFER_BASE) && (offset < XFER_END)) begin
        xfer_relative = offset[XFER_SHIFT+2:0] - XFER_BASE[XFER_SHIFT+2:0];
        owner = xfer_relative[XFER_SHIFT+:3];
        case (xfer_relative[XFER_SHIFT-1:0])
          `PG_XFER_DESC, `PG_XFER_CTRL: kind = CLASS_BOOT;
          default: kind = CLASS_FREE;
        endcase
      end

      if ((offset >= `PG_REG_REPAIR_BASE) && (offset < REPAIR_END)) begin
        repair_relative = offset[REPAIR_SHIFT+2:0] - REPAIR_BASE[REPAIR_SHIFT+2:0];
        owner = repair_relative[REPAIR_SHIFT+:3];
        if (repair_relative[REPAIR_SHIFT-1:0] < FMAP_END) begin
          kind = CLASS_FMAP;
        end else begin
          case (repair_relative[REPAIR_SHIFT-1:0])
            `PG_REP_ROUTER, `PG_REP_REPAIR_CTRL, `PG_REP_REBIND_LEN: kind = CLASS_HALTED;
            `PG_REP_KEY: kind = CLASS_KEY;
            `PG_REP_DUP_CTRL, `PG_REP_DUP_STATUS: kind = CLASS_HOST;
            default: kind = CLASS_FREE;
          endcase
        end
      end
      word_class = {kind, owner};
    end
  endfunction

  // rights of this initiator
  wire host_rights;
  wire [NC-1:0] own_core;
  wire [NC-1:0] master_rights;
  wire [NC-1:0] own_port;

  generate
    if (IS_REPAIR) begin : g_repair
      // a request of a run that the host started carries the host's rights instead of the port's own
      assign host_rights = rights_host[PORT_CORE];
      assign master_rights = {NC{rights_master[PORT_CORE]}};
      assign own_port = host_rights ? {NC{1'b0}} : ({{(NC - 1) {1'b0}}, 1'b1} << PORT_CORE);
      assign own_core = own_port;
    end else if (IS_LSU) begin : g_lsu
      assign host_rights = 1'b0;
      assign master_rights = {NC{1'b0}};
      assign own_port = {NC{1'b0}};
      assign own_core = {{(NC - 1) {1'b0}}, 1'b1} << PORT_CORE;
    end else begin : g_other
      assign host_rights = 1'b1;
      assign master_rights = {NC{1'b0}};
      assign own_port = {NC{1'b0}};
      assign own_core = {NC{1'b0}};
    end
  endgenerate

  wire [NC-1:0] ptcm_host_ok = {NC{host_rights && !boot_running}} & core_halted;
  wire [NC-1:0] ptcm_ok = ptcm_host_ok | (own_port & rights_own_ptcm) | master_rights;
  wire [NC-1:0] fmap_ok = ptcm_host_ok | (own_port & rights_local);

  // data TCMs: a burst that reaches the defect record needs the record rights
  wire [12:0] last_beat = {1'b0, addr[15:4]} + {9'd0, len};
  wire reaches_record = (last_beat >= RECORD_BEAT);
  wire [NC-1:0] dtcm_target = target[NC-1:0];
  wire [NC-1:0] record_ok = own_core | {NC{host_rights}};
  wire dtcm_refused = reaches_record && |(dtcm_target & ~record_ok);

  wire ptcm_refused = |(target[2*NC-1:NC] & ~ptcm_ok);

  // register block, word by word
  reg [3:0] word_refused;
  reg [CLASS_W+2:0] class_core;
  reg [CLASS_W-1:0] word_kind;
  reg [2:0] word_core;
  reg core_exists;
  reg halted;
  reg fmap_allowed;
  reg key_allowed;
  integer lane;
  integer core;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      class_core = word_class({addr[15:4], lane[1:0]});
      word_kind = class_core[CLASS_W+2:3];
      word_core = class_core[2:0];
      core_exists = 1'b0;
      halted = 1'b0;
      fmap_allowed = 1'b0;
      key_allowed = 1'b0;
      for (core = 0; core < NC; core = core + 1) begin
        if (word_core == core[2:0]) begin
          core_exists = 1'b1;
          halted = core_halted[core];
          fmap_allowed = fmap_ok[core];
          key_allowed = own_port[core];
        end
      end
      case (word_kind)
        CLASS_HOST: word_refused[lane] = !host_rights;
        CLASS_BOOT: word_refused[lane] = !host_rights || boot_running;
        CLASS_HALTED: word_refused[lane] = core_exists && (!host_rights || boot_running || !halted);
        CLASS_FMAP: word_refused[lane] = core_exists && !fmap_allowed;
        CLASS_KEY: word_refused[lane] = core_exists && !key_allowed;
        default: word_refused[lane] = 1'b0;
      endcase
      word_refused[lane] = word_refused[lane] && (|wstrb[4*lane+:4]);
    end
  end

  // a burst of more than one beat is taken only inside the fault-map words of one core
  wire [REPAIR_SHIFT-2:0] burst_relative = addr[REPAIR_SHIFT+2:4] - REPAIR_BASE[REPAIR_SHIFT+2:4];
  wire burst_in_repair = (addr[15:0] >= REPAIR_BASE) && (addr[15:0] < REPAIR_END);
  wire [REPAIR_SHIFT-4:0] burst_last_beat = {1'b0, burst_relative[REPAIR_SHIFT-5:0]} +
      {{(REPAIR_SHIFT - 3 - `PG_BUS_LEN_W) {1'b0}}, len};
  reg burst_fmap_ok;

  always @(*) begin
    burst_fmap_ok = 1'b0;
    for (core = 0; core < NC; core = core + 1) begin
      if (burst_relative[REPAIR_SHIFT-4+:3] == core[2:0]) begin
        burst_fmap_ok = fmap_ok[core];
      end
    end
  end

  wire fmap_burst = burst_in_repair && (burst_last_beat <= FMAP_LAST_BEAT[REPAIR_SHIFT-4:0]) && burst_fmap_ok;
  wire regs_refused = IS_LSU || ((len == {`PG_BUS_LEN_W{1'b0}}) ? (|word_refused) : !fmap_burst);

  assign refused = write && (dtcm_refused || ptcm_refused || (target[REG_TARGET] && regs_refused));

  wire unused_inputs = ^{target[AXI_TARGET], addr[31:16], addr[3:0], rights_master, rights_host};

endmodule
