`include "pg_defs.vh"

module pg_fetch #(
    parameter NUM_UNITS = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            core_start,
    input  wire [            `PG_PC_W-1:0] core_entry,
    output wire                            core_running,
    output wire                            core_halted,
    input  wire                            dbg_resume,
    input  wire                            dbg_step,
    output wire                            run_state,
    output wire                            run_start,
    output wire                            run_resume,
    input  wire                            hold,
    output wire                            fetch_enable,
    output wire [            `PG_PC_W-1:0] fetch_address,
    input  wire [NUM_UNITS*`PG_SLOT_W-1:0] fetch_bundle,
    input  wire                            fetch_mark,
    output wire                            if2_valid,
    output wire [            `PG_PC_W-1:0] if2_pc,
    output wire [NUM_UNITS*`PG_SLOT_W-1:0] if2_bundle,
    output wire                            if2_mark,
    input  wire                            id_move,
    input  wire                            id_issue,
    input  wire                            id_vector,
    input  wire [            `PG_PC_W-1:0] id_vector_target,
    input  wire                            id_stop,
    input  wire                            id_fault,
    input  wire [            `PG_PC_W-1:0] id_pc,
    input  wire                            id_branch,
    input  wire [            `PG_PC_W-1:0] id_branch_target,
    input  wire                            id_setup,
    input  wire                            id_setup_level,
    input  wire [                    15:0] id_setup_count,
    input  wire [            `PG_PC_W-1:0] id_setup_start,
    input  wire [            `PG_PC_W-1:0] id_setup_end,
    input  wire                            id_halt,
    input  wire                            id_reti,
    input  wire                            pipeline_empty,
    output wire                            flush,
    output wire [                     1:0] taken_valid,
    output wire                            reti_effect,
    input  wire                            debug_write,
    input  wire [                     5:0] debug_index,
    input  wire [                    15:0] debug_wdata,
    output wire [            `PG_PC_W-1:0] resume_pc,
    output wire [                     1:0] loop_active,
    output wire [          2*`PG_PC_W-1:0] loop_start,
    output wire [          2*`PG_PC_W-1:0] loop_finish,
    output wire [                    31:0] loop_count
);

  localparam BUNDLE_W = NUM_UNITS * `PG_SLOT_W;
  localparam PC_W = `PG_PC_W;

  localparam [1:0] STATE_HALTED = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;

  reg [1:0] state_reg;
  reg [PC_W-1:0] resume_pc_reg;

  // fetch overrides, entry 0 steers the next fetch
  reg [2:0] redirect_valid_reg;
  reg [3*PC_W-1:0] redirect_target_reg;

  reg if2_valid_reg;
  reg [PC_W-1:0] if2_pc_reg;
  reg if2_from_ram_reg;
  reg [BUNDLE_W-1:0] if2_held_reg;
  reg if2_held_mark_reg;

  // loop state seen by the fetch
  reg [1:0] spec_active_reg;
  reg [2*PC_W-1:0] spec_start_reg;
  reg [2*PC_W-1:0] spec_finish_reg;
  reg [31:0] spec_count_reg;

  // loop state of executed bundles
  reg [1:0] loop_active_reg;
  reg [2*PC_W-1:0] loop_start_reg;
  reg [2*PC_W-1:0] loop_finish_reg;
  reg [31:0] loop_count_reg;

  // taken branches among the last two issued bundles, bit 0 the latest
  reg [1:0] taken_valid_reg;
  reg [1:0] taken_reti_reg;
  reg [2*PC_W-1:0] taken_target_reg;

  wire running = (state_reg == STATE_RUN);
  wire start = (state_reg == STATE_HALTED) && core_start;
  wire resume = (state_reg == STATE_HALTED) && !core_start && (dbg_resume || dbg_step);
  wire stop = id_stop || id_fault;

  // register access of a halted core
  wire write_pc = debug_write && (debug_index == `PG_DBG_CTRL_PC);

  assign core_running = (state_reg != STATE_HALTED);
  assign core_halted  = (state_reg == STATE_HALTED);
  assign run_state    = running;
  assign run_start    = start;
  assign run_resume   = resume;

  // next fetch address
  wire [PC_W-1:0] sequential_address;
  wire [     1:0] sequential_active;
  wire [    31:0] sequential_count;

  pg_loop_next u_fetch_loop (
      .address     (if2_pc_reg),
      .active      (spec_active_reg),
      .start       (spec_start_reg),
      .finish      (spec_finish_reg),
      .count       (spec_count_reg),
      .next_address(sequential_address),
      .active_next (sequential_active),
      .count_next  (sequential_count)
  );

  wire if1_valid = running && (redirect_valid_reg[0] || if2_valid_reg);
  wire [PC_W-1:0] if1_address = redirect_valid_reg[0] ? redirect_target_reg[PC_W-1:0] :
                              sequential_address;
  wire fetch_now = id_move && if1_valid;
  wire fetch_sequential = fetch_now && !redirect_valid_reg[0];

  assign fetch_enable  = if1_valid;
  assign fetch_address = if1_address;

  // loop state after the bundle leaving decode
  reg [       1:0] setup_active;
  reg [2*PC_W-1:0] setup_start;
  reg [2*PC_W-1:0] setup_finish;
  reg [      31:0] setup_count;

  always @* begin
    setup_active = loop_active_reg;
    setup_start  = loop_start_reg;
    setup_finish = loop_finish_reg;
    setup_count  = loop_count_reg;
    if (id_setup) begin
      setup_active[id_setup_level] = 1'b1;
      setup_start[id_setup_level*PC_W+:PC_W] = id_setup_start;
      setup_finish[id_setup_level*PC_W+:PC_W] = id_setup_end;
      setup_count[id_setup_level*16+:16] = id_setup_count;
    end
  end

  wire [PC_W-1:0] rule_address;
  wire [     1:0] rule_active;
  wire [    31:0] rule_count;

  pg_loop_next u_commit_loop (
      .address     (id_pc),
      .active      (setup_active),
      .start       (setup_start),
      .finish      (setup_finish),
      .count       (setup_count),
      .next_address(rule_address),
      .active_next (rule_active),
      .count_next  (rule_count)
  );

  // a branch two bundles back takes effect and leaves the loops alone, unless HALT drops it
  wire branch_due = taken_valid_reg[1] && !id_halt;
  wire [PC_W-1:0] architectural_next = branch_due ? taken_target_reg[2*PC_W-1:PC_W] : rule_address;
  wire [1:0] commit_active = branch_due ? setup_active : rule_active;
  wire [31:0] commit_count = branch_due ? setup_count : rule_count;

  // a set-up in decode can replace a level that the fetch has already used on the two bundles
  // behind it, so the bundle in IF2 is checked against the executed loop state and refetched
  wire repair = id_issue && !id_halt && (!if2_valid_reg || (if2_pc_reg != architectural_next));
  wire halt_now = id_issue && id_halt;

  assign flush = id_vector || stop || halt_now || repair;
  assign taken_valid = taken_valid_reg;
  assign reti_effect = id_issue && branch_due && taken_reti_reg[1];

  // run state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_HALTED;
    end else begin
      case (state_reg)
        STATE_HALTED: if (core_start || resume) state_reg <= STATE_RUN;
        STATE_RUN: if (stop || halt_now) state_reg <= STATE_DRAIN;
        STATE_DRAIN: if (pipeline_empty && !hold) state_reg <= STATE_HALTED;
        default: state_reg <= STATE_HALTED;
      endcase
    end
  end

  // where a halted core continues
  always @(posedge clk) begin
    if (!rst_n) begin
      resume_pc_reg <= {PC_W{1'b0}};
    end else if (stop) begin
      resume_pc_reg <= id_pc;
    end else if (halt_now) begin
      resume_pc_reg <= rule_address;
    end else if (write_pc) begin
      resume_pc_reg <= debug_wdata[PC_W-1:0];
    end
  end

  assign resume_pc = resume_pc_reg;

  // fetch overrides
  always @(posedge clk) begin
    if (!rst_n) begin
      redirect_valid_reg <= 3'b000;
    end else if (start) begin
      redirect_valid_reg <= 3'b001;
    end else if (resume) begin
      redirect_valid_reg <= {taken_valid_reg[0], taken_valid_reg[1], 1'b1};
    end else if (id_vector) begin
      redirect_valid_reg <= 3'b001;
    end else if (stop || halt_now) begin
      redirect_valid_reg <= 3'b000;
    end else if (repair) begin
      redirect_valid_reg <= {id_branch, taken_valid_reg[0], 1'b1};
    end else if (fetch_now) begin
      redirect_valid_reg <= {1'b0, redirect_valid_reg[2:1]};
      if (id_issue && id_branch) begin
        redirect_valid_reg[0] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      redirect_target_reg[PC_W-1:0] <= core_entry;
    end else if (resume) begin
      // the branches still owed follow the kept bundle, the older one first
      redirect_target_reg <= {
        taken_target_reg[PC_W-1:0], taken_target_reg[2*PC_W-1:PC_W], resume_pc_reg
      };
    end else if (id_vector) begin
      redirect_target_reg[PC_W-1:0] <= id_vector_target;
    end else if (repair) begin
      redirect_target_reg <= {id_branch_target, taken_target_reg[PC_W-1:0], architectural_next};
    end else if (fetch_now) begin
      redirect_target_reg <= {{PC_W{1'b0}}, redirect_target_reg[3*PC_W-1:PC_W]};
      if (id_issue && id_branch) begin
        redirect_target_reg[PC_W-1:0] <= id_branch_target;
      end
    end
  end

  // the ram is read every cycle whatever decode decides, so IF2 keeps its bundle here
  always @(posedge clk) begin
    if (!rst_n || flush || !running) begin
      if2_valid_reg <= 1'b0;
    end else if (id_move) begin
      if2_valid_reg <= if1_valid;
    end
  end

  always @(posedge clk) begin
    if (id_move) begin
      if2_pc_reg <= if1_address;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if2_from_ram_reg <= 1'b0;
    end else begin
      if2_from_ram_reg <= id_move;
    end
  end

  always @(posedge clk) begin
    if (!id_move && if2_from_ram_reg) begin
      if2_held_reg      <= fetch_bundle;
      if2_held_mark_reg <= fetch_mark;
    end
  end

  assign if2_valid  = if2_valid_reg;
  assign if2_pc     = if2_pc_reg;
  assign if2_bundle = if2_from_ram_reg ? fetch_bundle : if2_held_reg;
  assign if2_mark   = if2_from_ram_reg ? fetch_mark : if2_held_mark_reg;

  // speculative loop state, repaired from the executed copy
  always @(posedge clk) begin
    if (!rst_n) begin
      spec_active_reg <= 2'b00;
      spec_start_reg  <= {2 * PC_W{1'b0}};
      spec_finish_reg <= {2 * PC_W{1'b0}};
      spec_count_reg  <= 32'd0;
    end else if (start || resume || id_vector || stop) begin
      spec_active_reg <= loop_active_reg;
      spec_start_reg  <= loop_start_reg;
      spec_finish_reg <= loop_finish_reg;
      spec_count_reg  <= loop_count_reg;
    end else if (halt_now || repair) begin
      spec_active_reg <= commit_active;
      spec_start_reg  <= setup_start;
      spec_finish_reg <= setup_finish;
      spec_count_reg  <= commit_count;
    end else begin
      if (fetch_sequential) begin
        spec_active_reg <= sequential_active;
        spec_count_reg  <= sequential_count;
      end
      if (id_issue && id_setup) begin
        spec_active_reg[id_setup_level] <= 1'b1;
        spec_start_reg[id_setup_level*PC_W+:PC_W] <= id_setup_start;
        spec_finish_reg[id_setup_level*PC_W+:PC_W] <= id_setup_end;
        spec_count_reg[id_setup_level*16+:16] <= id_setup_count;
      end
    end
  end

  // loop registers are architectural and survive a halt and restart
  always @(posedge clk) begin
    if (!rst_n) begin
      loop_active_reg <= 2'b00;
      loop_start_reg  <= {2 * PC_W{1'b0}};
      loop_finish_reg <= {2 * PC_W{1'b0}};
      loop_count_reg  <= 32'd0;
    end else if (id_issue) begin
      loop_active_reg <= commit_active;
      loop_start_reg  <= setup_start;
      loop_finish_reg <= setup_finish;
      loop_count_reg  <= commit_count;
    end else if (debug_write) begin
      case (debug_index)
        `PG_DBG_CTRL_LOOP_ON: loop_active_reg <= debug_wdata[1:0];
        `PG_DBG_CTRL_L0_START: loop_start_reg[PC_W-1:0] <= debug_wdata[PC_W-1:0];
        `PG_DBG_CTRL_L0_END: loop_finish_reg[PC_W-1:0] <= debug_wdata[PC_W-1:0];
        `PG_DBG_CTRL_L0_COUNT: loop_count_reg[15:0] <= debug_wdata[15:0];
        `PG_DBG_CTRL_L1_START: loop_start_reg[2*PC_W-1:PC_W] <= debug_wdata[PC_W-1:0];
        `PG_DBG_CTRL_L1_END: loop_finish_reg[2*PC_W-1:PC_W] <= debug_wdata[PC_W-1:0];
        `PG_DBG_CTRL_L1_COUNT: loop_count_reg[31:16] <= debug_wdata[15:0];
        default: ;
      endcase
    end
  end

  assign loop_active = loop_active_reg;
  assign loop_start  = loop_start_reg;
  assign loop_finish = loop_finish_reg;
  assign loop_count  = loop_count_reg;

  // a halt request keeps the branches owed for a resume
  always @(posedge clk) begin
    if (!rst_n || start || id_vector || id_fault || halt_now || write_pc) begin
      taken_valid_reg <= 2'b00;
    end else if (id_issue) begin
      taken_valid_reg <= {taken_valid_reg[0], id_branch};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reti_reg <= 2'b00;
    end else if (id_issue) begin
      taken_reti_reg <= {taken_reti_reg[0], id_reti};
    end
  end

  always @(posedge clk) begin
    if (id_issue) begin
      taken_target_reg <= {taken_target_reg[PC_W-1:0], id_branch_target};
    end
  end

endmodule
