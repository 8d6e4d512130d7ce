`include "pg_defs.vh"

module pg_boundary (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    core_running,
    input  wire                                    run_state,
    input  wire                                    run_start,
    input  wire                                    run_resume,
    input  wire                                    core_halt_req,
    input  wire [                    `PG_PC_W-1:0] core_vbase,
    input  wire                                    irq_valid,
    input  wire [               `PG_IRQ_SRC_W-1:0] irq_source,
    output wire                                    irq_take,
    output wire [               `PG_IRQ_SRC_W-1:0] irq_take_source,
    input  wire                                    dbg_step,
    input  wire [         `PG_NUM_BREAKPOINTS-1:0] dbg_bp_enable,
    input  wire [`PG_NUM_BREAKPOINTS*`PG_PC_W-1:0] dbg_bp_addr,
    output wire [                             1:0] dbg_halt_reason,
    output wire [                             1:0] dbg_bp_hit,
    input  wire                                    hold,
    input  wire                                    frontend_enable,
    input  wire                                    id_move,
    input  wire [                    `PG_PC_W-1:0] if2_pc,
    input  wire                                    id_valid,
    input  wire [                    `PG_PC_W-1:0] id_pc,
    input  wire                                    id_illegal,
    input  wire                                    id_unrepairable,
    input  wire                                    id_mark,
    input  wire                                    id_issue,
    input  wire                                    id_halt,
    input  wire                                    split,
    input  wire                                    route_first,
    input  wire                                    route_wait,
    input  wire                                    route_reroute,
    input  wire [                             1:0] taken_valid,
    input  wire                                    reti_effect,
    output wire                                    boundary_block,
    output wire                                    id_exception,
    output wire                                    id_fault,
    output wire                                    id_stop,
    output wire                                    id_interrupt,
    output wire [                    `PG_PC_W-1:0] vector_target,
    input  wire                                    debug_write,
    input  wire [                             5:0] debug_index,
    input  wire [                    `PG_PC_W-1:0] debug_wdata,
    output wire                                    interrupt_mask,
    output wire                                    core_exception,
    output wire [                    `PG_PC_W-1:0] core_epc,
    output wire [                             3:0] core_cause,
    output wire [                            31:0] perf_cycles,
    output wire [                            31:0] perf_bundles,
    output wire [                            31:0] perf_interlock,
    output wire [                            31:0] perf_reroutes,
    output wire [                            31:0] perf_fallback,
    output wire [                            31:0] perf_fallback_unmarked
);

  localparam PC_W = `PG_PC_W;
  localparam BP = `PG_NUM_BREAKPOINTS;

  // offered interrupt, registered at the core input
  reg                      irq_valid_reg;
  reg  [`PG_IRQ_SRC_W-1:0] irq_source_reg;
  reg  [         PC_W-1:0] irq_vector_reg;
  reg                      irq_take_reg;
  reg  [`PG_IRQ_SRC_W-1:0] irq_take_source_reg;

  wire [  `PG_IRQ_SRC_W:0] vector_slot = {1'b0, irq_source} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_valid_reg <= 1'b0;
    end else begin
      irq_valid_reg <= irq_valid;
    end
  end

  always @(posedge clk) begin
    irq_source_reg <= irq_source;
    irq_vector_reg <= core_vbase + {{(PC_W - `PG_IRQ_SRC_W - 3) {1'b0}}, vector_slot, 2'b00};
  end

  // breakpoint match of the bundle entering decode
  reg [BP-1:0] bp_match_reg;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      bp_match_reg <= {BP{1'b0}};
    end else if (id_move) begin
      for (b = 0; b < BP; b = b + 1) begin
        bp_match_reg[b] <= dbg_bp_enable[b] && (dbg_bp_addr[b*PC_W+:PC_W] == if2_pc);
      end
    end
  end

  reg [1:0] bp_first;

  always @* begin
    bp_first = 2'd0;
    for (b = BP - 1; b >= 0; b = b - 1) begin
      if (bp_match_reg[b]) begin
        bp_first = b[1:0];
      end
    end
  end

  // run control
  reg        halt_pending_reg;
  reg        step_reg;
  reg        step_done_reg;
  reg        fresh_reg;
  reg        mask_reg;
  reg  [1:0] halt_reason_reg;
  reg  [1:0] bp_hit_reg;

  // a resumed or stepped core passes the breakpoint it stopped at and takes no interrupt first
  wire       bp_stop = (|bp_match_reg) && !fresh_reg;
  wire       stop_wanted = step_done_reg || bp_stop || halt_pending_reg;
  wire       irq_wanted = irq_valid_reg && !mask_reg && !(|taken_valid) && !fresh_reg && !step_reg;

  // every term is a register, so the issue enable stays shallow
  wire       at_boundary = run_state && id_valid && !split;
  wire       act = frontend_enable && at_boundary;

  assign boundary_block = at_boundary && (stop_wanted || irq_wanted);
  assign id_stop = act && stop_wanted;
  assign id_interrupt = act && !stop_wanted && irq_wanted;
  assign id_exception = act && !stop_wanted && !irq_wanted && id_illegal;
  assign id_fault = act && !stop_wanted && !irq_wanted && !id_illegal && id_unrepairable;
  assign vector_target = id_interrupt ? irq_vector_reg : core_vbase;

  wire halt_now = id_issue && id_halt;

  always @(posedge clk) begin
    if (!rst_n || !run_state) begin
      halt_pending_reg <= 1'b0;
    end else if (core_halt_req) begin
      halt_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg      <= 1'b0;
      step_done_reg <= 1'b0;
      fresh_reg     <= 1'b0;
    end else if (run_resume) begin
      step_reg      <= dbg_step;
      step_done_reg <= 1'b0;
      fresh_reg     <= 1'b1;
    end else if (!run_state || id_stop) begin
      step_reg      <= 1'b0;
      step_done_reg <= 1'b0;
      fresh_reg     <= 1'b0;
    end else begin
      if (route_first || id_exception) begin
        fresh_reg <= 1'b0;
      end
      if (step_reg && (id_issue || id_exception)) begin
        step_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_reason_reg <= `PG_HALT_OTHER;
      bp_hit_reg      <= 2'd0;
    end else if (id_stop) begin
      halt_reason_reg <= step_done_reg ? `PG_HALT_STEP :
                         bp_stop ? `PG_HALT_BREAKPOINT : `PG_HALT_REQUEST;
      bp_hit_reg <= bp_first;
    end else if (halt_now || id_fault) begin
      halt_reason_reg <= `PG_HALT_OTHER;
    end
  end

  assign dbg_halt_reason = halt_reason_reg;
  assign dbg_bp_hit = bp_hit_reg;

  // interrupt acknowledge
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_take_reg <= 1'b0;
    end else begin
      irq_take_reg <= id_interrupt;
    end
  end

  always @(posedge clk) begin
    if (id_interrupt) begin
      irq_take_source_reg <= irq_source_reg;
    end
  end

  assign irq_take = irq_take_reg;
  assign irq_take_source = irq_take_source_reg;

  // exception state
  reg [PC_W-1:0] epc_reg;
  reg [     3:0] cause_reg;
  reg            exception_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epc_reg       <= {PC_W{1'b0}};
      cause_reg     <= `PG_CAUSE_NONE;
      exception_reg <= 1'b0;
      mask_reg      <= 1'b0;
    end else begin
      exception_reg <= id_exception || id_fault;
      if (id_exception || id_fault || id_interrupt) begin
        epc_reg <= id_pc;
      end else if (debug_write && (debug_index == `PG_DBG_CTRL_EPC)) begin
        epc_reg <= debug_wdata[PC_W-1:0];
      end
      if (id_exception) begin
        cause_reg <= `PG_CAUSE_ILLEGAL;
      end else if (id_fault) begin
        cause_reg <= `PG_CAUSE_UNREPAIR;
      end else if (id_interrupt) begin
        cause_reg <= (irq_source_reg == `PG_IRQ_SRC_BUS_ERROR) ? `PG_CAUSE_BUS : `PG_CAUSE_IRQ;
      end else if (debug_write && (debug_index == `PG_DBG_CTRL_CAUSE)) begin
        cause_reg <= debug_wdata[3:0];
      end
      if (id_interrupt) begin
        mask_reg <= 1'b1;
      end else if (run_start || reti_effect) begin
        mask_reg <= 1'b0;
      end else if (debug_write && (debug_index == `PG_DBG_CTRL_IMASK)) begin
        mask_reg <= debug_wdata[0];
      end
    end
  end

  assign interrupt_mask = mask_reg;
  assign core_exception = exception_reg;
  assign core_epc = epc_reg;
  assign core_cause = cause_reg;

  // performance counters
  reg [31:0] cycles_reg;
  reg [31:0] bundles_reg;
  reg [31:0] interlock_reg;
  reg [31:0] reroutes_reg;
  reg [31:0] fallback_reg;
  reg [31:0] unmarked_reg;

  wire fallback = route_wait || (frontend_enable && split);
  wire waiting = id_valid && !hold && !route_first && !fallback && !id_exception && !id_fault &&
      !id_stop && !id_interrupt;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_reg    <= 32'd0;
      bundles_reg   <= 32'd0;
      interlock_reg <= 32'd0;
      reroutes_reg  <= 32'd0;
      fallback_reg  <= 32'd0;
      unmarked_reg  <= 32'd0;
    end else begin
      if (route_reroute) begin
        reroutes_reg <= reroutes_reg + 1'b1;
      end
      if (fallback) begin
        fallback_reg <= fallback_reg + 1'b1;
      end
      if (fallback && !id_mark) begin
        unmarked_reg <= unmarked_reg + 1'b1;
      end
      if (core_running) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
      if (id_issue) begin
        bundles_reg <= bundles_reg + 1'b1;
      end
      if (waiting) begin
        interlock_reg <= interlock_reg + 1'b1;
      end
    end
  end

  assign perf_cycles = cycles_reg;
  assign perf_bundles = bundles_reg;
  assign perf_interlock = interlock_reg;
  assign perf_reroutes = reroutes_reg;
  assign perf_fallback = fallback_reg;
  assign perf_fallback_unmarked = unmarked_reg;

endmodule
