`include "pg_defs.vh"

module pg_xbar_decode #(
    parameter NUM_CORES = 4,
    parameter INDEX = 0,
    parameter NUM_TARGETS = 10
) (
    input  wire [ `PG_BUS_AW-1:0] addr,
    input  wire [        8*3-1:0] remap_core,
    input  wire [            3:0] remap_tasks,
    output wire [NUM_TARGETS-1:0] target,
    output reg                    decode_error
);

  localparam WINDOW_W = `PG_BUS_AW - `PG_WINDOW_SHIFT;
  localparam CORE_IDX_W = 3;
  localparam AXI_TARGET = 2 * NUM_CORES;
  localparam REG_TARGET = 2 * NUM_CORES + 1;
  localparam IS_CORE_PORT = (INDEX < 2 * NUM_CORES);
  localparam OWN_CORE = INDEX % NUM_CORES;
  localparam [`PG_BUS_AW-1:0] DTCM_BASE = `PG_ADDR_DTCM_BASE;
  localparam [`PG_BUS_AW-1:0] TASK_BASE = `PG_ADDR_TASK_BASE;
  localparam [`PG_BUS_AW-1:0] PTCM_BASE = `PG_ADDR_PTCM_BASE;
  localparam [`PG_BUS_AW-1:0] PTCM_BYTES = `PG_PTCM_DEPTH * 32;
  localparam [`PG_BUS_AW-1:0] DTCM_BYTES = `PG_DTCM_BYTES;
  localparam [`PG_BUS_AW-1:0] MARK_OFFSET = `PG_MARK_OFFSET;
  localparam [`PG_BUS_AW-1:0] MARK_BYTES = `PG_PTCM_DEPTH * 4;
  localparam [`PG_BUS_AW-1:0] CSR_LAST = `PG_ADDR_CSR_BASE + `PG_CSR_BYTES - 1;
  localparam [`PG_BUS_AW-1:0] OWN_LAST = `PG_ADDR_OWN_BASE + `PG_DTCM_BYTES - 1;
  localparam WIDE_W = 8;
  localparam [WIDE_W-1:0] AXI_TARGET_IDX = AXI_TARGET[WIDE_W-1:0];
  localparam [WIDE_W-1:0] REG_TARGET_IDX = REG_TARGET[WIDE_W-1:0];
  localparam [WIDE_W-1:0] OWN_TARGET_IDX = OWN_CORE[WIDE_W-1:0];
  localparam [WIDE_W-1:0] PTCM_TARGET_BASE = NUM_CORES[WIDE_W-1:0];

  // The core and task regions are 128 windows each, so the upper window
  // bits name the region and the low seven bits the core or task.
  localparam REGION_LSB = 7;
  localparam REGION_SHIFT = `PG_WINDOW_SHIFT + REGION_LSB;
  localparam [REGION_LSB-1:0] CORE_COUNT = NUM_CORES[REGION_LSB-1:0];
  localparam [CORE_IDX_W:0] REMAP_CORE_COUNT = NUM_CORES[CORE_IDX_W:0];

  wire [`PG_BUS_AW-1:0] offset = {{WINDOW_W{1'b0}}, addr[`PG_WINDOW_SHIFT-1:0]};
  wire [REGION_LSB-1:0] window_index = addr[REGION_SHIFT-1:`PG_WINDOW_SHIFT];

  wire in_own = (addr <= OWN_LAST);
  wire in_dtcm = (addr[`PG_BUS_AW-1:REGION_SHIFT] == DTCM_BASE[`PG_BUS_AW-1:REGION_SHIFT]);
  wire in_task = (addr[`PG_BUS_AW-1:REGION_SHIFT] == TASK_BASE[`PG_BUS_AW-1:REGION_SHIFT]);
  wire in_ptcm = (addr[`PG_BUS_AW-1:REGION_SHIFT] == PTCM_BASE[`PG_BUS_AW-1:REGION_SHIFT]);
  wire in_csr = (addr >= `PG_ADDR_CSR_BASE) && (addr <= CSR_LAST);
  wire in_ext = (addr >= `PG_ADDR_EXT_BASE);

  wire core_exists = (window_index < CORE_COUNT);
  wire dtcm_offset_ok = (offset < DTCM_BYTES);
  wire mark_offset_ok = (offset >= MARK_OFFSET) && (offset < MARK_OFFSET + MARK_BYTES);
  wire ptcm_offset_ok = (offset < PTCM_BYTES) || mark_offset_ok;

  // task remap
  wire [CORE_IDX_W-1:0] task_index = window_index[CORE_IDX_W-1:0];
  wire task_in_table = (window_index[REGION_LSB-1:CORE_IDX_W] == 0) && ({1'b0, task_index} < remap_tasks);
  reg [CORE_IDX_W-1:0] task_core;
  integer entry;

  always @(*) begin
    task_core = {CORE_IDX_W{1'b0}};
    for (entry = 0; entry < 8; entry = entry + 1) begin
      if (task_index == entry[CORE_IDX_W-1:0]) begin
        task_core = remap_core[entry*CORE_IDX_W+:CORE_IDX_W];
      end
    end
  end
  wire task_core_exists = ({1'b0, task_core} < REMAP_CORE_COUNT);

  reg [WIDE_W-1:0] target_wide;

  always @(*) begin
    target_wide  = {WIDE_W{1'b0}};
    decode_error = 1'b1;
    if (in_own) begin
      target_wide  = OWN_TARGET_IDX;
      decode_error = !IS_CORE_PORT;
    end else if (in_dtcm) begin
      target_wide  = {1'b0, window_index};
      decode_error = !(core_exists && dtcm_offset_ok);
    end else if (in_task) begin
      target_wide  = {{(WIDE_W - CORE_IDX_W) {1'b0}}, task_core};
      decode_error = !(task_in_table && task_core_exists && dtcm_offset_ok);
    end else if (in_ptcm) begin
      target_wide  = PTCM_TARGET_BASE + {1'b0, window_index};
      decode_error = !(core_exists && ptcm_offset_ok);
    end else if (in_csr) begin
      target_wide  = REG_TARGET_IDX;
      decode_error = 1'b0;
    end else if (in_ext) begin
      target_wide  = AXI_TARGET_IDX;
      decode_error = 1'b0;
    end
  end

  assign target = decode_error ? {NUM_TARGETS{1'b0}} : ({{(NUM_TARGETS - 1) {1'b0}}, 1'b1} << target_wide);

endmodule
