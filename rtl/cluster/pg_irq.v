`include "pg_defs.vh"

module pg_irq #(
    parameter NUM_CORES = 4,
    parameter IRQ_LINES = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire [                11:0] access_beat,
    input  wire                        write_enable,
    input  wire [      `PG_BUS_DW-1:0] write_data,
    input  wire [      `PG_BUS_SW-1:0] write_strobe,
    output reg  [      `PG_BUS_DW-1:0] read_data,
    output wire [`PG_IRQ_STATUS_W-1:0] status_bits,
    output wire [`PG_IRQ_STATUS_W-1:0] enable_bits,

    input wire [IRQ_LINES-1:0] irq_lines,
    input wire                 event_boot_done,
    input wire                 event_boot_error,
    input wire                 event_tasks_ended,
    input wire [NUM_CORES-1:0] core_exception,
    input wire [NUM_CORES-1:0] ecc_uncorrectable,
    input wire [NUM_CORES-1:0] bus_error,
    input wire [NUM_CORES-1:0] xfer_event_done,
    input wire [NUM_CORES-1:0] xfer_event_error,
    input wire [NUM_CORES-1:0] xfer_chain,
    input wire                 fw_event,
    input wire [NUM_CORES-1:0] dup_event,

    input wire [      8*3-1:0] remap_core,
    input wire [NUM_CORES-1:0] core_running,

    output wire [              NUM_CORES-1:0] irq_offer_valid,
    output wire [NUM_CORES*`PG_IRQ_SRC_W-1:0] irq_offer_source,
    input  wire [              NUM_CORES-1:0] irq_take,
    input  wire [NUM_CORES*`PG_IRQ_SRC_W-1:0] irq_take_source,

    output wire irq_host
);

  localparam SOURCES = `PG_IRQ_SOURCES;
  localparam SRC_W = `PG_IRQ_SRC_W;
  localparam TASK_W = 3;
  localparam LEVELS = 16;
  localparam ROUTE_W = 8;
  localparam STATUS_BITS = `PG_IRQ_STATUS_W;
  localparam BEAT_W = 12;
  localparam LINES = (IRQ_LINES > 16) ? 16 : IRQ_LINES;
  localparam [TASK_W:0] TASK_LIMIT = NUM_CORES[TASK_W:0];

  localparam [BEAT_W-1:0] BEAT_STATUS = 12'h001;
  localparam [BEAT_W-1:0] BEAT_PENDING = 12'h068;
  localparam [BEAT_W-4:0] ROUTE_REGION = 9'h00C;

  localparam STATUS_BOOT_DONE = 0;
  localparam STATUS_BOOT_ERROR = 1;
  localparam STATUS_TASKS_ENDED = 2;
  localparam STATUS_EXCEPTION = 3;
  localparam STATUS_ECC = 4;
  localparam STATUS_BUS = 5;
  localparam STATUS_FIREWALL = 6;
  localparam STATUS_DUP = `PG_IRQ_STATUS_DUP;
  localparam FIRST_UNUSED = `PG_IRQ_SRC_DUP + 1;

  // sources that can become pending
  localparam [SOURCES-1:0] LINE_MASK = {{(SOURCES - LINES) {1'b0}}, {LINES{1'b1}}};
  localparam [SOURCES-1:0] EVENT_MASK = 32'h03FF_0000;
  localparam [SOURCES-1:0] SOURCE_MASK = LINE_MASK | EVENT_MASK;

  function [31:0] strobe_mask;
    input [3:0] strobe;
    begin
      strobe_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    end
  endfunction

  // one-hot of the highest set bit
  function [LEVELS-1:0] highest;
    input [LEVELS-1:0] levels;
    integer level;
    reg above;
    begin
      highest = {LEVELS{1'b0}};
      above   = 1'b0;
      for (level = LEVELS - 1; level >= 0; level = level - 1) begin
        highest[level] = levels[level] && !above;
        above = above || levels[level];
      end
    end
  endfunction

  // index of the lowest set bit
  function [SRC_W-1:0] lowest;
    input [SOURCES-1:0] sources;
    integer source;
    reg found;
    begin
      lowest = {SRC_W{1'b0}};
      found  = 1'b0;
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (sources[source] && !found) begin
          lowest = source[SRC_W-1:0];
          found  = 1'b1;
        end
      end
    end
  endfunction

  reg  [   STATUS_BITS-1:0] status_reg;
  reg  [   STATUS_BITS-1:0] enable_reg;
  reg                       host_reg;
  reg  [         LINES-1:0] line_prev_reg;
  reg  [       SOURCES-1:0] pending_reg;
  reg  [       ROUTE_W-1:0] route_reg       [  0:SOURCES-1];
  reg  [       SOURCES-1:0] eligible_reg    [0:NUM_CORES-1];
  reg  [     NUM_CORES-1:0] offer_valid_reg;
  reg  [         SRC_W-1:0] offer_source_reg[0:NUM_CORES-1];

  wire [   STATUS_BITS-1:0] status_set;
  wire [   STATUS_BITS-1:0] status_clear;
  wire                      write_status;
  wire                      write_pending;
  wire [       SOURCES-1:0] source_set;
  wire [       SOURCES-1:0] host_clear;
  reg  [       SOURCES-1:0] take_clear;
  wire [       SOURCES-1:0] pending_next;
  wire [       SOURCES-1:0] route_enable;
  wire [     SOURCES*3-1:0] route_core;
  wire [SOURCES*LEVELS-1:0] route_level;
  wire [    SOURCES*32-1:0] route_words;
  wire                      unused_inputs;

  // host status, events win over a clear in the same cycle
  assign write_status = write_enable && (access_beat == BEAT_STATUS);
  assign status_clear = write_status ? write_data[STATUS_BITS-1:0] & {STATUS_BITS{write_strobe[0]}} :
      {STATUS_BITS{1'b0}};

  assign status_set[STATUS_BOOT_DONE] = event_boot_done;
  assign status_set[STATUS_BOOT_ERROR] = event_boot_error;
  assign status_set[STATUS_TASKS_ENDED] = event_tasks_ended;
  assign status_set[STATUS_EXCEPTION] = |core_exception;
  assign status_set[STATUS_ECC] = |ecc_uncorrectable;
  assign status_set[STATUS_BUS] = (|bus_error) || (|xfer_event_error);
  assign status_set[STATUS_FIREWALL] = fw_event;
  assign status_set[STATUS_DUP] = |dup_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {STATUS_BITS{1'b0}};
      enable_reg <= {STATUS_BITS{1'b0}};
      host_reg   <= 1'b0;
    end else begin
      status_reg <= (status_reg & ~status_clear) | status_set;
      host_reg   <= |(status_reg & enable_reg);
      if (write_status && write_strobe[4]) begin
        enable_reg <= write_data[32+:STATUS_BITS];
      end
    end
  end

  // pending sources
  generate
    if (LINES < 16) begin : g_no_line
      assign source_set[15:LINES] = {(16 - LINES) {1'b0}};
    end
  endgenerate

  assign source_set[LINES-1:0] = irq_lines[LINES-1:0] & ~line_prev_reg;
  assign source_set[`PG_IRQ_SRC_BOOT_DONE] = event_boot_done;
  assign source_set[`PG_IRQ_SRC_BOOT_ERROR] = event_boot_error;
  assign source_set[`PG_IRQ_SRC_TASKS_END] = event_tasks_ended;
  assign source_set[`PG_IRQ_SRC_EXCEPTION] = |core_exception;
  assign source_set[`PG_IRQ_SRC_ECC] = |ecc_uncorrectable;
  assign source_set[`PG_IRQ_SRC_BUS_ERROR] = |bus_error;
  assign source_set[`PG_IRQ_SRC_FIREWALL] = fw_event;
  assign source_set[`PG_IRQ_SRC_XFER_DONE] = |(xfer_event_done & xfer_chain);
  assign source_set[`PG_IRQ_SRC_XFER_ERROR] = |(xfer_event_error & xfer_chain);
  assign source_set[`PG_IRQ_SRC_DUP] = |dup_event;
  assign source_set[SOURCES-1:FIRST_UNUSED] = {(SOURCES - FIRST_UNUSED) {1'b0}};

  assign write_pending = write_enable && (access_beat == BEAT_PENDING);
  assign host_clear = write_pending ? write_data[31:0] & strobe_mask(
      write_strobe[3:0]
  ) : {SOURCES{1'b0}};

  integer core;

  always @(*) begin
    take_clear = {SOURCES{1'b0}};
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (irq_take[core]) begin
        take_clear[irq_take_source[SRC_W*core+:SRC_W]] = 1'b1;
      end
    end
  end

  // a new event keeps the bit set against a take or a host clear
  assign pending_next = ((pending_reg & ~(host_clear | take_clear)) | source_set) & SOURCE_MASK;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_prev_reg <= {LINES{1'b0}};
      pending_reg   <= {SOURCES{1'b0}};
    end else begin
      line_prev_reg <= irq_lines[LINES-1:0];
      pending_reg   <= pending_next;
    end
  end

  // route registers, four to a beat
  genvar gs;
  genvar gk;
  generate
    for (gs = 0; gs < SOURCES; gs = gs + 1) begin : g_route
      localparam [BEAT_W-1:0] ROUTE_BEAT = {ROUTE_REGION, 3'd0} + (gs >> 2);
      localparam LANE = gs & 3;

      wire [TASK_W-1:0] task_index = route_reg[gs][`PG_IRQ_ROUTE_TASK];

      always @(posedge clk) begin
        if (!rst_n) begin
          route_reg[gs] <= {ROUTE_W{1'b0}};
        end else if (write_enable && (access_beat == ROUTE_BEAT) && write_strobe[4*LANE]) begin
          route_reg[gs] <= write_data[32*LANE+:ROUTE_W];
        end
      end

      // a task number at or above NUM_CORES names no task
      assign route_enable[gs] = route_reg[gs][`PG_IRQ_ROUTE_ENABLE] && ({1'b0, task_index} < TASK_LIMIT);
      assign route_core[3*gs+:3] = remap_core[3*task_index+:3];
      assign route_level[LEVELS*gs+:LEVELS] = {{(LEVELS - 1) {1'b0}}, 1'b1} <<
          route_reg[gs][`PG_IRQ_ROUTE_PRIO];
      assign route_words[32*gs+:32] = {24'd0, route_reg[gs]};
    end

    // per core: eligible sources, then the pick one cycle later
    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_core
      localparam [2:0] CORE_INDEX = gk;

      wire    [SOURCES-1:0] routed;
      reg     [SOURCES-1:0] offered_elsewhere;
      reg     [SOURCES-1:0] taken_elsewhere;
      reg     [SOURCES-1:0] candidates;
      reg     [ LEVELS-1:0] levels;
      reg     [ LEVELS-1:0] top_level;
      reg     [SOURCES-1:0] winners;
      integer               source;
      integer               other;

      for (gs = 0; gs < SOURCES; gs = gs + 1) begin : g_source
        assign routed[gs] = route_enable[gs] && (route_core[3*gs+:3] == CORE_INDEX);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          eligible_reg[gk] <= {SOURCES{1'b0}};
        end else begin
          eligible_reg[gk] <= pending_next & routed & {SOURCES{core_running[gk]}};
        end
      end

      // a source still offered to another core after a remap waits until that offer is
      // withdrawn and its take, if any, has been seen, so that it is taken once
      always @(*) begin
        offered_elsewhere = {SOURCES{1'b0}};
        taken_elsewhere   = {SOURCES{1'b0}};
        for (other = 0; other < NUM_CORES; other = other + 1) begin
          if ((other != gk) && offer_valid_reg[other]) begin
            offered_elsewhere[offer_source_reg[other]] = 1'b1;
          end
          if ((other != gk) && irq_take[other]) begin
            taken_elsewhere[irq_take_source[SRC_W*other+:SRC_W]] = 1'b1;
          end
        end
        candidates = eligible_reg[gk] & ~take_clear & ~offered_elsewhere;

        levels = {LEVELS{1'b0}};
        for (source = 0; source < SOURCES; source = source + 1) begin
          if (candidates[source]) begin
            levels = levels | route_level[LEVELS*source+:LEVELS];
          end
        end
        top_level = highest(levels);

        for (source = 0; source < SOURCES; source = source + 1) begin
          winners[source] = candidates[source] && |(route_level[LEVELS*source+:LEVELS] & top_level);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          offer_valid_reg[gk]  <= 1'b0;
          offer_source_reg[gk] <= {SRC_W{1'b0}};
        end else begin
          offer_valid_reg[gk]  <= |candidates;
          offer_source_reg[gk] <= lowest(winners);
        end
      end

      // A core that loses an offered source to a remap can still take it two cycles after its last
      // offer, which is the first cycle of the new core's offer, so that take withdraws the new offer.
      assign irq_offer_valid[gk] = offer_valid_reg[gk] && !taken_elsewhere[offer_source_reg[gk]];
      assign irq_offer_source[SRC_W*gk+:SRC_W] = offer_source_reg[gk];
    end
  endgenerate

  // read data of the interrupt beats
  always @(*) begin
    read_data = {`PG_BUS_DW{1'b0}};
    if (access_beat[BEAT_W-1:3] == ROUTE_REGION) begin
      read_data = route_words[`PG_BUS_DW*access_beat[2:0]+:`PG_BUS_DW];
    end else if (access_beat == BEAT_PENDING) begin
      read_data = {96'd0, pending_reg};
    end
  end

  // lines above the sixteen line sources, bits outside the interrupt fields
  assign unused_inputs = ^{irq_lines, write_data, write_strobe};

  assign status_bits = status_reg;
  assign enable_bits = enable_reg;
  assign irq_host = host_reg;

endmodule
