`include "pg_defs.vh"

module pg_coord #(
    parameter NUM_CORES = 4,
    parameter NUM_UNITS = 6,
    parameter [NUM_CORES*NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_CORES * NUM_UNITS{3'b111}}
) (
    input wire clk,
    input wire rst_n,
    input wire boot_auto,

    input  wire                             boot_request,
    input  wire                             fetch_request,
    input  wire [            NUM_CORES-1:0] core_start_request,
    input  wire [            NUM_CORES-1:0] core_halt_request,
    input  wire [   NUM_CORES*`PG_PC_W-1:0] core_entry_value,
    input  wire [                     31:0] boot_table,
    input  wire [                      3:0] num_tasks,
    input  wire [        NUM_CORES*256-1:0] task_words,
    input  wire [                  8*3-1:0] remap_core,
    output wire                             num_tasks_write,
    output wire [                      3:0] num_tasks_value,
    output wire                             table_write,
    output wire [                      3:0] table_write_beat,
    output wire [           `PG_BUS_DW-1:0] table_write_data,
    output wire                             boot_busy,
    output wire                             boot_done,
    output wire                             boot_error,
    output wire [            NUM_CORES-1:0] tasks_ended,
    output wire [                     31:0] boot_cycles,
    output wire [NUM_CORES*`PG_STATE_W-1:0] core_state,
    output wire [          NUM_CORES*4-1:0] task_state,
    output wire [                     15:0] coord_status,
    output wire                             event_boot_done,
    output wire                             event_boot_error,
    output wire                             event_tasks_ended,

    output wire                     fetch_req_valid,
    input  wire                     fetch_req_ready,
    output wire [   `PG_BUS_AW-1:0] fetch_req_addr,
    output wire [`PG_BUS_LEN_W-1:0] fetch_req_len,
    input  wire                     fetch_rsp_valid,
    input  wire [   `PG_BUS_DW-1:0] fetch_rsp_rdata,
    input  wire [              1:0] fetch_rsp_err,
    input  wire                     fetch_rsp_last,

    input  wire [         NUM_CORES-1:0] dtcm_ready,
    input  wire [         NUM_CORES-1:0] core_running,
    input  wire [         NUM_CORES-1:0] core_halted,
    input  wire [         NUM_CORES-1:0] core_exception,
    input  wire [       NUM_CORES*4-1:0] core_cause,
    output wire [         NUM_CORES-1:0] core_start,
    output wire [NUM_CORES*`PG_PC_W-1:0] core_entry,
    output wire [         NUM_CORES-1:0] core_halt_req,
    output wire [       NUM_CORES*3-1:0] core_task_id,

    output wire [           NUM_CORES-1:0] xfer_direct_valid,
    input  wire [           NUM_CORES-1:0] xfer_direct_ready,
    output wire [NUM_CORES*`PG_BUS_AW-1:0] xfer_direct_source,
    output wire [NUM_CORES*`PG_BUS_AW-1:0] xfer_direct_destination,
    output wire [        NUM_CORES*32-1:0] xfer_direct_length,
    input  wire [           NUM_CORES-1:0] xfer_event_done,
    input  wire [           NUM_CORES-1:0] xfer_event_error
);

  localparam WORD_W = 32;
  localparam TASK_W = 3;
  localparam BEAT_W = `PG_BUS_AW - 4;
  localparam LEN_W = `PG_BUS_LEN_W;
  localparam [3:0] CORE_COUNT = NUM_CORES[3:0];
  localparam [WORD_W:0] DATA_LIMIT = {17'd0, `PG_DEFECT_BASE};
  localparam [WORD_W-1:0] PROG_LIMIT = `PG_PTCM_DEPTH;

  localparam PROGRESS_W = 3;
  localparam [PROGRESS_W-1:0] PROGRESS_NONE = 3'd0;
  localparam [PROGRESS_W-1:0] PROGRESS_PROGRAM = 3'd1;
  localparam [PROGRESS_W-1:0] PROGRESS_DATA = 3'd2;
  localparam [PROGRESS_W-1:0] PROGRESS_RELEASED = 3'd4;

  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_LOCAL = 3'd1;
  localparam [PHASE_W-1:0] PHASE_BARRIER = 3'd2;
  localparam [PHASE_W-1:0] PHASE_RELEASED = 3'd4;

  // cluster sequencer
  localparam GLOBAL_W = 4;
  localparam [GLOBAL_W-1:0] G_STARTUP = 4'd0;
  localparam [GLOBAL_W-1:0] G_IDLE = 4'd1;
  localparam [GLOBAL_W-1:0] G_FETCH_HEADER = 4'd2;
  localparam [GLOBAL_W-1:0] G_FETCH_HEADER_WAIT = 4'd3;
  localparam [GLOBAL_W-1:0] G_FETCH_ENTRIES = 4'd4;
  localparam [GLOBAL_W-1:0] G_FETCH_ENTRIES_WAIT = 4'd5;
  localparam [GLOBAL_W-1:0] G_CHECK = 4'd6;
  localparam [GLOBAL_W-1:0] G_WAIT_TCM = 4'd7;
  localparam [GLOBAL_W-1:0] G_LOCAL = 4'd8;
  localparam [GLOBAL_W-1:0] G_BARRIER = 4'd9;
  localparam [GLOBAL_W-1:0] G_RELEASE = 4'd10;
  localparam [GLOBAL_W-1:0] G_ABORT = 4'd11;

  // per-core sequencer
  localparam LOCAL_W = 4;
  localparam [LOCAL_W-1:0] L_STARTUP = 4'd0;
  localparam [LOCAL_W-1:0] L_STOP = 4'd1;
  localparam [LOCAL_W-1:0] L_CHECK = 4'd2;
  localparam [LOCAL_W-1:0] L_PROGRAM = 4'd3;
  localparam [LOCAL_W-1:0] L_PROGRAM_WAIT = 4'd4;
  localparam [LOCAL_W-1:0] L_DATA = 4'd5;
  localparam [LOCAL_W-1:0] L_DATA_WAIT = 4'd6;
  localparam [LOCAL_W-1:0] L_REPAIRED = 4'd7;
  localparam [LOCAL_W-1:0] L_FAILED = 4'd8;
  localparam [LOCAL_W-1:0] L_RUNNING = 4'd9;
  localparam [LOCAL_W-1:0] L_HALTED = 4'd10;
  localparam [LOCAL_W-1:0] L_EXCEPTION = 4'd11;
  localparam [LOCAL_W-1:0] L_IDLE = 4'd12;

  reg     [            GLOBAL_W-1:0] global_reg;
  reg     [            GLOBAL_W-1:0] global_next;
  reg                                failed_reg;
  reg                                done_reg;
  reg     [              WORD_W-1:0] cycles_reg;
  reg     [             PHASE_W-1:0] phase_reg;
  reg     [                     3:0] spares_reg;
  reg                                event_done_reg;
  reg                                event_error_reg;
  reg                                event_ended_reg;
  reg                                all_ended_reg;

  reg     [              BEAT_W-1:0] fetch_addr_reg;
  reg     [                 LEN_W:0] fetch_left_reg;
  reg     [                     3:0] fetch_beat_reg;
  reg                                fetch_bad_reg;
  reg                                num_tasks_write_reg;
  reg     [                     3:0] num_tasks_value_reg;
  reg                                table_write_reg;
  reg     [                     3:0] table_beat_reg;
  reg     [          `PG_BUS_DW-1:0] table_data_reg;

  reg     [           NUM_CORES-1:0] assigned_reg;
  reg     [    NUM_CORES*TASK_W-1:0] task_of_core_reg;
  reg     [           NUM_CORES-1:0] released_mask_reg;
  reg     [           NUM_CORES-1:0] tasks_ended_reg;
  reg     [           NUM_CORES-1:0] unassigned_reg;
  reg     [NUM_CORES*PROGRESS_W-1:0] progress_reg;

  reg                                table_invalid;
  reg     [           NUM_CORES-1:0] check_assigned;
  reg     [    NUM_CORES*TASK_W-1:0] check_task_of_core;
  reg     [           NUM_CORES-1:0] task_halted;
  reg     [           NUM_CORES-1:0] task_unassign;
  reg     [NUM_CORES*PROGRESS_W-1:0] progress_next;
  reg     [                     3:0] spares_count;

  wire    [               8*256-1:0] task_table;
  wire                               boot_start;
  wire                               fetch_start;
  wire                               release_now;
  wire    [           NUM_CORES-1:0] reported;
  wire    [           NUM_CORES-1:0] core_failed;
  wire    [           NUM_CORES-1:0] core_limits_bad;
  wire    [           NUM_CORES-1:0] core_task_ended;
  wire    [           NUM_CORES-1:0] core_idle_at_release;
  wire    [NUM_CORES*PROGRESS_W-1:0] core_progress;
  wire    [           NUM_CORES-1:0] core_progress_write;
  wire    [              WORD_W-1:0] header_count;
  wire                               header_large;
  wire    [               LEN_W-1:0] boundary_len;
  wire    [               LEN_W-1:0] left_len;
  wire    [               LEN_W-1:0] fetch_len;
  wire                               all_ended;
  wire                               unused_inputs;

  integer                            task_index;
  integer                            core_index;
  integer                            other_index;

  // an operator class is present when any unit of the core has it in the mix
  function class_present;
    input integer core;
    input integer operator;
    integer unit;
    begin
      class_present = 1'b0;
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        class_present = class_present | UNIT_OPS[`PG_OPS_W*(core*NUM_UNITS+unit)+operator];
      end
    end
  endfunction

  // task words of absent cores read as zero, so that every index is in range
  generate
    if (NUM_CORES < 8) begin : g_pad
      assign task_table = {{((8 - NUM_CORES) * 256) {1'b0}}, task_words};
    end else begin : g_full
      assign task_table = task_words;
    end
  endgenerate

  // a boot request is taken only while idle, and FETCH wins over BOOT
  assign boot_start = (global_reg == G_IDLE) && boot_request && !fetch_request;
  assign fetch_start = ((global_reg == G_STARTUP) && boot_auto) ||
      ((global_reg == G_IDLE) && fetch_request);
  assign release_now = (global_reg == G_RELEASE);

  assign header_count = fetch_rsp_rdata[WORD_W-1:0];
  assign header_large = (header_count[WORD_W-1:4] != {(WORD_W - 4) {1'b0}});

  always @(*) begin
    global_next = global_reg;
    case (global_reg)
      G_STARTUP: begin
        global_next = boot_auto ? G_FETCH_HEADER : G_IDLE;
      end
      G_IDLE: begin
        if (fetch_start) begin
          global_next = G_FETCH_HEADER;
        end else if (boot_start) begin
          global_next = G_CHECK;
        end
      end
      G_FETCH_HEADER: begin
        if (fetch_req_ready) begin
          global_next = G_FETCH_HEADER_WAIT;
        end
      end
      G_FETCH_HEADER_WAIT: begin
        if (fetch_rsp_valid) begin
          if ((fetch_rsp_err != `PG_RSP_OKAY) || header_large || (header_count[3:0] > CORE_COUNT)) begin
            global_next = G_ABORT;
          end else if (header_count[3:0] == 4'd0) begin
            global_next = G_CHECK;
          end else begin
            global_next = G_FETCH_ENTRIES;
          end
        end
      end
      G_FETCH_ENTRIES: begin
        if (fetch_req_ready) begin
          global_next = G_FETCH_ENTRIES_WAIT;
        end
      end
      G_FETCH_ENTRIES_WAIT: begin
        if (fetch_rsp_valid && fetch_rsp_last) begin
          if (fetch_bad_reg || (fetch_rsp_err != `PG_RSP_OKAY)) begin
            global_next = G_ABORT;
          end else if (fetch_left_reg == {{LEN_W{1'b0}}, 1'b1}) begin
            global_next = G_CHECK;
          end else begin
            global_next = G_FETCH_ENTRIES;
          end
        end
      end
      G_CHECK: begin
        global_next = table_invalid ? G_ABORT : G_WAIT_TCM;
      end
      G_WAIT_TCM: begin
        if (&dtcm_ready) begin
          global_next = G_LOCAL;
        end
      end
      G_LOCAL: begin
        if (&reported) begin
          global_next = G_BARRIER;
        end
      end
      G_BARRIER: begin
        global_next = G_RELEASE;
      end
      G_RELEASE: begin
        global_next = G_IDLE;
      end
      G_ABORT: begin
        global_next = G_IDLE;
      end
      default: begin
        global_next = G_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      global_reg <= G_STARTUP;
    end else begin
      global_reg <= global_next;
    end
  end

  // table fetch through the host window initiator, bursts kept inside a 4 KB page
  assign boundary_len = (fetch_addr_reg[7:4] == 4'hF) ? ~fetch_addr_reg[3:0] : 4'hF;
  assign left_len = fetch_left_reg[LEN_W-1:0] - 1'b1;
  assign fetch_len = (global_reg == G_FETCH_HEADER) ? {LEN_W{1'b0}} :
      (boundary_len < left_len) ? boundary_len : left_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_addr_reg      <= {BEAT_W{1'b0}};
      fetch_left_reg      <= {(LEN_W + 1) {1'b0}};
      fetch_beat_reg      <= 4'd0;
      fetch_bad_reg       <= 1'b0;
      num_tasks_write_reg <= 1'b0;
      num_tasks_value_reg <= 4'd0;
      table_write_reg     <= 1'b0;
      table_beat_reg      <= 4'd0;
    end else begin
      num_tasks_write_reg <= 1'b0;
      table_write_reg     <= 1'b0;

      if (fetch_start) begin
        fetch_addr_reg <= boot_table[`PG_BUS_AW-1:4];
      end

      if ((global_reg == G_FETCH_HEADER_WAIT) && fetch_rsp_valid) begin
        num_tasks_write_reg <= 1'b1;
        num_tasks_value_reg <= header_large ? 4'hF : header_count[3:0];
        fetch_addr_reg      <= fetch_addr_reg + 1'b1;
        fetch_left_reg      <= {header_count[3:0], 1'b0};
        fetch_beat_reg      <= 4'd0;
        fetch_bad_reg       <= 1'b0;
      end

      if ((global_reg == G_FETCH_ENTRIES_WAIT) && fetch_rsp_valid) begin
        fetch_beat_reg  <= fetch_beat_reg + 1'b1;
        fetch_addr_reg  <= fetch_addr_reg + 1'b1;
        fetch_left_reg  <= fetch_left_reg - 1'b1;
        table_write_reg <= (fetch_rsp_err == `PG_RSP_OKAY);
        table_beat_reg  <= fetch_beat_reg;
        if (fetch_rsp_err != `PG_RSP_OKAY) begin
          fetch_bad_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if ((global_reg == G_FETCH_ENTRIES_WAIT) && fetch_rsp_valid) begin
      table_data_reg <= fetch_rsp_rdata;
    end
  end

  // placement: every task needs a core of its own that exists
  always @(*) begin
    table_invalid      = (num_tasks > CORE_COUNT);
    check_assigned     = {NUM_CORES{1'b0}};
    check_task_of_core = {(NUM_CORES * TASK_W) {1'b0}};
    for (task_index = 0; task_index < NUM_CORES; task_index = task_index + 1) begin
      if (task_index < num_tasks) begin
        if ({1'b0, remap_core[TASK_W*task_index+:TASK_W]} >= CORE_COUNT) begin
          table_invalid = 1'b1;
        end
        for (other_index = 0; other_index < task_index; other_index = other_index + 1) begin
          if (remap_core[TASK_W*other_index+:TASK_W] == remap_core[TASK_W*task_index+:TASK_W]) begin
            table_invalid = 1'b1;
          end
        end
        for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
          if (remap_core[TASK_W*task_index+:TASK_W] == core_index[TASK_W-1:0]) begin
            check_assigned[core_index] = 1'b1;
            check_task_of_core[TASK_W*core_index+:TASK_W] = task_index[TASK_W-1:0];
          end
        end
      end
    end
  end

  // per-task views of the per-core events
  always @(*) begin
    task_halted   = {NUM_CORES{1'b0}};
    task_unassign = {NUM_CORES{1'b0}};
    progress_next = progress_reg;
    spares_count  = 4'd0;
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      spares_count = spares_count + {3'd0, core_idle_at_release[core_index]};
    end
    for (task_index = 0; task_index < NUM_CORES; task_index = task_index + 1) begin
      for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
        if (assigned_reg[core_index] &&
            (task_of_core_reg[TASK_W*core_index+:TASK_W] == task_index[TASK_W-1:0])) begin
          if (core_task_ended[core_index]) begin
            task_halted[task_index] = 1'b1;
          end
          if (core_limits_bad[core_index] || (release_now && core_failed[core_index])) begin
            task_unassign[task_index] = 1'b1;
          end
          if (core_progress_write[core_index]) begin
            progress_next[PROGRESS_W*task_index+:PROGRESS_W] =
                core_progress[PROGRESS_W*core_index+:PROGRESS_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assigned_reg      <= {NUM_CORES{1'b0}};
      task_of_core_reg  <= {(NUM_CORES * TASK_W) {1'b0}};
      released_mask_reg <= {NUM_CORES{1'b0}};
      tasks_ended_reg   <= {NUM_CORES{1'b0}};
      unassigned_reg    <= {NUM_CORES{1'b0}};
      progress_reg      <= {NUM_CORES{PROGRESS_NONE}};
    end else if (boot_start || fetch_start) begin
      assigned_reg      <= {NUM_CORES{1'b0}};
      released_mask_reg <= {NUM_CORES{1'b0}};
      tasks_ended_reg   <= {NUM_CORES{1'b0}};
      unassigned_reg    <= {NUM_CORES{1'b0}};
      progress_reg      <= {NUM_CORES{PROGRESS_NONE}};
    end else begin
      if ((global_reg == G_CHECK) && !table_invalid) begin
        assigned_reg     <= check_assigned;
        task_of_core_reg <= check_task_of_core;
      end else begin
        assigned_reg <= assigned_reg & ~core_limits_bad & ~(release_now ? core_failed : {NUM_CORES{1'b0}});
      end
      if (release_now) begin
        released_mask_reg <= assigned_reg & ~core_failed;
      end
      tasks_ended_reg <= tasks_ended_reg | task_halted;
      unassigned_reg  <= unassigned_reg | task_unassign;
      progress_reg    <= progress_next;
    end
  end

  // boot status and events
  assign all_ended = (released_mask_reg != {NUM_CORES{1'b0}}) &&
      ((tasks_ended_reg & released_mask_reg) == released_mask_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      failed_reg      <= 1'b0;
      done_reg        <= 1'b0;
      cycles_reg      <= {WORD_W{1'b0}};
      phase_reg       <= PHASE_IDLE;
      spares_reg      <= 4'd0;
      event_done_reg  <= 1'b0;
      event_error_reg <= 1'b0;
      event_ended_reg <= 1'b0;
      all_ended_reg   <= 1'b0;
    end else begin
      event_done_reg  <= 1'b0;
      event_error_reg <= 1'b0;
      all_ended_reg   <= all_ended;
      event_ended_reg <= all_ended && !all_ended_reg;

      if (boot_start || fetch_start) begin
        failed_reg <= 1'b0;
        done_reg   <= 1'b0;
        cycles_reg <= {{(WORD_W - 1) {1'b0}}, 1'b1};
        phase_reg  <= PHASE_LOCAL;
      end else if (boot_busy) begin
        cycles_reg <= cycles_reg + 1'b1;
      end

      if (global_reg == G_BARRIER) begin
        phase_reg <= PHASE_BARRIER;
      end

      // a task left without a core is reported at release
      if (release_now) begin
        phase_reg <= PHASE_RELEASED;
        spares_reg <= spares_count;
        done_reg <= 1'b1;
        failed_reg <= (unassigned_reg != {NUM_CORES{1'b0}}) || (core_failed != {NUM_CORES{1'b0}});
        event_done_reg <= 1'b1;
        event_error_reg <= (unassigned_reg != {NUM_CORES{1'b0}}) || (core_failed != {NUM_CORES{1'b0}});
      end

      if (global_reg == G_ABORT) begin
        phase_reg       <= PHASE_IDLE;
        failed_reg      <= 1'b1;
        event_error_reg <= 1'b1;
      end
    end
  end

  // per-core sequencers
  genvar gk;
  generate
    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_core
      localparam [WORD_W-1:0] PTCM_ADDR = `PG_ADDR_PTCM_BASE | (gk << `PG_WINDOW_SHIFT);
      localparam [WORD_W-1:0] DTCM_ADDR = `PG_ADDR_DTCM_BASE | (gk << `PG_WINDOW_SHIFT);
      localparam HAS_SHIFT = class_present(gk, `PG_OPS_SHIFT);
      localparam HAS_MAC = class_present(gk, `PG_OPS_MAC);

      reg  [    LOCAL_W-1:0] state_reg;
      reg  [    LOCAL_W-1:0] state_next;
      reg                    start_reg;
      reg  [   `PG_PC_W-1:0] entry_reg;
      reg                    halt_reg;
      reg                    seen_running_reg;
      reg                    exception_seen_reg;
      reg                    limits_ok_reg;
      reg  [`PG_STATE_W-1:0] code;

      wire [     TASK_W-1:0] task_id;
      wire [     WORD_W-1:0] prog_addr;
      wire [     WORD_W-1:0] prog_len;
      wire [     WORD_W-1:0] data_addr;
      wire [     WORD_W-1:0] data_len;
      wire [     WORD_W-1:0] data_dst;
      wire [     WORD_W-1:0] entry_word;
      wire [     WORD_W-1:0] required;
      wire                   classes_ok;
      wire                   stopped;
      wire                   host_start;
      wire                   halted_now;
      wire                   unused_task_bits;

      assign task_id = task_of_core_reg[TASK_W*gk+:TASK_W];
      assign prog_addr = task_table[WORD_W*{task_id, `PG_TASK_PROG_ADDR}+:WORD_W];
      assign prog_len = task_table[WORD_W*{task_id, `PG_TASK_PROG_LEN}+:WORD_W];
      assign data_addr = task_table[WORD_W*{task_id, `PG_TASK_DATA_ADDR}+:WORD_W];
      assign data_len = task_table[WORD_W*{task_id, `PG_TASK_DATA_LEN}+:WORD_W];
      assign data_dst = task_table[WORD_W*{task_id, `PG_TASK_DATA_DST}+:WORD_W];
      assign entry_word = task_table[WORD_W*{task_id, `PG_TASK_ENTRY}+:WORD_W];
      assign required = task_table[WORD_W*{task_id, `PG_TASK_REQ}+:WORD_W];

      // ALU and MEM are on every core
      assign classes_ok = !(required[`PG_REQ_SHIFT] && !HAS_SHIFT) &&
          !(required[`PG_REQ_MAC] && !HAS_MAC);

      // image limits, registered a cycle ahead of the check
      always @(posedge clk) begin
        limits_ok_reg <= (prog_len <= PROG_LIMIT) && (data_len[3:0] == 4'd0) &&
            (data_dst[3:0] == 4'd0) && (({1'b0, data_dst} + {1'b0, data_len}) <= DATA_LIMIT);
      end

      assign stopped = core_halted[gk] && !core_running[gk];
      assign host_start = core_start_request[gk] && !boot_busy && (state_reg != L_RUNNING);
      assign halted_now = seen_running_reg && stopped;

      always @(*) begin
        state_next = state_reg;
        if (boot_start || fetch_start) begin
          state_next = L_STOP;
        end else if (host_start) begin
          state_next = L_RUNNING;
        end else begin
          case (state_reg)
            L_STOP: begin
              if ((global_reg == G_LOCAL) && stopped) begin
                state_next = L_CHECK;
              end else if (global_reg == G_ABORT) begin
                state_next = L_STARTUP;
              end
            end
            L_CHECK: begin
              if (!assigned_reg[gk] || !limits_ok_reg) begin
                state_next = L_REPAIRED;
              end else if (!classes_ok) begin
                state_next = L_FAILED;
              end else begin
                state_next = L_PROGRAM;
              end
            end
            L_PROGRAM: begin
              if (xfer_direct_ready[gk]) begin
                state_next = L_PROGRAM_WAIT;
              end
            end
            L_PROGRAM_WAIT: begin
              if (xfer_event_error[gk]) begin
                state_next = L_FAILED;
              end else if (xfer_event_done[gk]) begin
                state_next = L_DATA;
              end
            end
            L_DATA: begin
              if (xfer_direct_ready[gk]) begin
                state_next = L_DATA_WAIT;
              end
            end
            L_DATA_WAIT: begin
              if (xfer_event_error[gk]) begin
                state_next = L_FAILED;
              end else if (xfer_event_done[gk]) begin
                state_next = L_REPAIRED;
              end
            end
            L_REPAIRED: begin
              if (release_now) begin
                state_next = assigned_reg[gk] ? L_RUNNING : L_IDLE;
              end
            end
            L_RUNNING: begin
              if (halted_now) begin
                state_next = (exception_seen_reg && (core_cause[4*gk+:4] == `PG_CAUSE_UNREPAIR)) ?
                    L_EXCEPTION : L_HALTED;
              end
            end
            default: begin
              state_next = state_reg;
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg          <= L_STARTUP;
          start_reg          <= 1'b0;
          entry_reg          <= {`PG_PC_W{1'b0}};
          halt_reg           <= 1'b0;
          seen_running_reg   <= 1'b0;
          exception_seen_reg <= 1'b0;
        end else begin
          state_reg <= state_next;
          start_reg <= (release_now && (state_reg == L_REPAIRED) && assigned_reg[gk]) || host_start;

          if (release_now) begin
            entry_reg <= entry_word[`PG_PC_W-1:0];
          end else if (host_start) begin
            entry_reg <= core_entry_value[`PG_PC_W*gk+:`PG_PC_W];
          end

          if (boot_start || fetch_start || (core_halt_request[gk] && !boot_busy)) begin
            halt_reg <= 1'b1;
          end else if (core_halted[gk]) begin
            halt_reg <= 1'b0;
          end

          if (start_reg) begin
            seen_running_reg <= 1'b0;
          end else if (core_running[gk]) begin
            seen_running_reg <= 1'b1;
          end

          // an unrepairable operation halts the core with an exception
          if (start_reg) begin
            exception_seen_reg <= 1'b0;
          end else if (core_exception[gk]) begin
            exception_seen_reg <= 1'b1;
          end
        end
      end

      always @(*) begin
        case (state_reg)
          L_STARTUP: code = `PG_ST_STARTUP;
          L_STOP: code = `PG_ST_STARTUP;
          L_CHECK: code = `PG_ST_STARTUP;
          L_REPAIRED: code = `PG_ST_REPAIR_DONE;
          L_FAILED: code = `PG_ST_REPAIR_FAILED;
          L_RUNNING: code = `PG_ST_RUNNING;
          L_HALTED: code = `PG_ST_HALTED;
          L_EXCEPTION: code = `PG_ST_EXCEPTION;
          L_IDLE: code = `PG_ST_IDLE;
          default: code = `PG_ST_LOADING;
        endcase
      end

      assign reported[gk] = (state_reg == L_REPAIRED) || (state_reg == L_FAILED);
      assign core_failed[gk] = (state_reg == L_FAILED);
      assign core_limits_bad[gk] = (state_reg == L_CHECK) && assigned_reg[gk] && !limits_ok_reg;
      assign core_task_ended[gk] = (state_reg == L_RUNNING) && halted_now;
      assign core_idle_at_release[gk] = release_now && (state_reg == L_REPAIRED) && !assigned_reg[gk];
      assign core_progress_write[gk] =
          ((state_reg == L_PROGRAM_WAIT) && xfer_event_done[gk]) ||
          ((state_reg == L_DATA_WAIT) && xfer_event_done[gk]) ||
          (release_now && (state_reg == L_REPAIRED));
      assign core_progress[PROGRESS_W*gk+:PROGRESS_W] =
          (state_reg == L_PROGRAM_WAIT) ? PROGRESS_PROGRAM :
          (state_reg == L_DATA_WAIT) ? PROGRESS_DATA : PROGRESS_RELEASED;

      assign xfer_direct_valid[gk] = (state_reg == L_PROGRAM) || (state_reg == L_DATA);
      assign xfer_direct_source[WORD_W*gk+:WORD_W] = (state_reg == L_DATA) ? data_addr : prog_addr;
      assign xfer_direct_destination[WORD_W*gk+:WORD_W] =
          (state_reg == L_DATA) ? (DTCM_ADDR | {16'd0, data_dst[15:0]}) : PTCM_ADDR;
      assign xfer_direct_length[WORD_W*gk+:WORD_W] =
          (state_reg == L_DATA) ? data_len : {prog_len[WORD_W-6:0], 5'd0};

      assign core_state[`PG_STATE_W*gk+:`PG_STATE_W] = code;
      assign core_start[gk] = start_reg;
      assign core_entry[`PG_PC_W*gk+:`PG_PC_W] = entry_reg;
      assign core_halt_req[gk] = halt_reg;
      assign core_task_id[TASK_W*gk+:TASK_W] = task_id;

      assign unused_task_bits = ^{
        entry_word[WORD_W-1:`PG_PC_W], required[WORD_W-1:4], required[`PG_REQ_ALU],
        required[`PG_REQ_MEM]
      };
    end

    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_task
      assign task_state[4*gk+:4] = {unassigned_reg[gk], progress_reg[PROGRESS_W*gk+:PROGRESS_W]};
    end
  endgenerate

  assign unused_inputs     = ^{boot_table[3:0], remap_core};

  assign fetch_req_valid   = (global_reg == G_FETCH_HEADER) || (global_reg == G_FETCH_ENTRIES);
  assign fetch_req_addr    = {fetch_addr_reg, 4'b0000};
  assign fetch_req_len     = fetch_len;
  assign num_tasks_write   = num_tasks_write_reg;
  assign num_tasks_value   = num_tasks_value_reg;
  assign table_write       = table_write_reg;
  assign table_write_beat  = table_beat_reg;
  assign table_write_data  = table_data_reg;
  assign boot_busy         = (global_reg != G_IDLE) && (global_reg != G_STARTUP);
  assign boot_done         = done_reg;
  assign boot_error        = failed_reg;
  assign tasks_ended       = tasks_ended_reg;
  assign boot_cycles       = cycles_reg;
  assign coord_status      = {4'd0, spares_reg, 1'b0, phase_reg, 4'd0};
  assign event_boot_done   = event_done_reg;
  assign event_boot_error  = event_error_reg;
  assign event_tasks_ended = event_ended_reg;

endmodule
