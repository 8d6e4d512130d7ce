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
    input  wire [           NUM_CORES-1:0] xfer_event_error,
    output wire [           NUM_CORES-1:0] xfer_abort,
    input  wire [           NUM_CORES-1:0] xfer_aborted,

    output wire [NUM_CORES-1:0] selftest_start,
    output wire [NUM_CORES-1:0] guard_start,
    input  wire [NUM_CORES-1:0] selftest_done,
    input  wire [NUM_CORES-1:0] diag_done,
    input  wire [NUM_CORES-1:0] guard_done,
    input  wire [NUM_CORES-1:0] guard_port_pass,

    output wire [   NUM_CORES-1:0] engine_start,
    output wire [ NUM_CORES*3-1:0] engine_target,
    output wire [NUM_CORES*11-1:0] engine_length,
    output wire [   NUM_CORES-1:0] engine_kat_start,
    input  wire [   NUM_CORES-1:0] engine_busy,
    input  wire [   NUM_CORES-1:0] engine_done,
    input  wire [   NUM_CORES-1:0] engine_error,
    input  wire [   NUM_CORES-1:0] engine_progress,
    input  wire [   NUM_CORES-1:0] engine_kat_done,
    input  wire [   NUM_CORES-1:0] engine_kat_pass,
    input  wire [   NUM_CORES-1:0] repair_progress,

    input  wire [             1:0] repair_cfg,
    input  wire [            31:0] barrier_limit,
    input  wire [            31:0] watchdog_limit,
    input  wire [ NUM_CORES*4-1:0] class_healthy,
    input  wire [   NUM_CORES-1:0] fmap_empty,
    input  wire [   NUM_CORES-1:0] key_done,
    input  wire [   NUM_CORES-1:0] repair_ctrl_selftest,
    input  wire [   NUM_CORES-1:0] repair_ctrl_rebind,
    input  wire [NUM_CORES*11-1:0] rebind_length,
    output wire [ NUM_CORES*4-1:0] defect_flags,
    output wire [ NUM_CORES*4-1:0] repair_status,
    output wire [   NUM_CORES-1:0] host_run,
    input  wire [   NUM_CORES-1:0] debug_hold,

    output wire                          remap_write,
    output wire [                   2:0] remap_task,
    output wire [                   2:0] remap_value,
    output wire [         NUM_CORES-1:0] entry_write,
    output wire [NUM_CORES*`PG_PC_W-1:0] entry_value,

    output wire                 boot_running,
    output wire [NUM_CORES-1:0] rights_local,
    output wire [NUM_CORES-1:0] rights_own_ptcm,
    output wire [NUM_CORES-1:0] rights_master,
    output wire [NUM_CORES-1:0] rights_host
);

  localparam WORD_W = 32;
  localparam TASK_W = 3;
  localparam BEAT_W = `PG_BUS_AW - 4;
  localparam LEN_W = `PG_BUS_LEN_W;
  localparam [3:0] CORE_COUNT = NUM_CORES[3:0];
  localparam [WORD_W:0] DATA_LIMIT = {17'd0, `PG_DEFECT_BASE};
  localparam [WORD_W-1:0] PROG_LIMIT = `PG_PTCM_DEPTH;
  localparam PROGRESS_W = 3;
  localparam PHASE_W = 3;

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
  localparam [GLOBAL_W-1:0] G_LIMITS = 4'd8;
  localparam [GLOBAL_W-1:0] G_LOCAL = 4'd9;
  localparam [GLOBAL_W-1:0] G_BARRIER = 4'd10;
  localparam [GLOBAL_W-1:0] G_GLOBAL_START = 4'd11;
  localparam [GLOBAL_W-1:0] G_GLOBAL = 4'd12;
  localparam [GLOBAL_W-1:0] G_RELEASE = 4'd13;
  localparam [GLOBAL_W-1:0] G_ABORT = 4'd14;
  localparam [GLOBAL_W-1:0] G_DRAIN = 4'd15;

  reg     [            GLOBAL_W-1:0] global_reg;
  reg     [            GLOBAL_W-1:0] global_next;
  reg                                failed_reg;
  reg                                done_reg;
  reg     [              WORD_W-1:0] cycles_reg;
  reg                                barrier_expired_reg;
  reg     [             PHASE_W-1:0] phase_reg;
  reg     [                     3:0] spares_reg;
  reg                                event_done_reg;
  reg                                event_error_reg;
  reg                                event_ended_reg;
  reg                                all_ended_reg;
  reg     [           NUM_CORES-1:0] stop_abort_reg;
  reg     [           NUM_CORES-1:0] abort_owed_reg;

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
  reg     [    NUM_CORES*TASK_W-1:0] core_task_reg;
  reg     [           NUM_CORES-1:0] task_released_reg;
  reg     [           NUM_CORES-1:0] tasks_ended_reg;
  reg     [           NUM_CORES-1:0] unassigned_reg;
  reg     [NUM_CORES*PROGRESS_W-1:0] progress_reg;
  reg     [           NUM_CORES-1:0] limits_ok_reg;
  reg     [    NUM_CORES*TASK_W-1:0] engine_target_reg;
  reg     [        NUM_CORES*11-1:0] engine_length_reg;

  reg                                table_invalid;
  reg     [           NUM_CORES-1:0] check_assigned;
  reg     [    NUM_CORES*TASK_W-1:0] check_task_of_core;
  reg     [           NUM_CORES-1:0] task_halted;
  reg     [           NUM_CORES-1:0] task_unassign;
  reg     [NUM_CORES*PROGRESS_W-1:0] progress_next;
  reg     [           NUM_CORES-1:0] assigned_next;
  reg     [    NUM_CORES*TASK_W-1:0] task_of_core_next;
  reg     [    NUM_CORES*TASK_W-1:0] core_of_task;
  reg     [           NUM_CORES-1:0] task_hosted;
  reg     [           NUM_CORES-1:0] task_released_next;
  reg     [    NUM_CORES*TASK_W-1:0] core_task_next;
  reg     [                     3:0] spares_count;

  wire    [               8*256-1:0] task_table;
  wire                               boot_start;
  wire                               fetch_start;
  wire                               boot_begin;
  wire                               release_now;
  wire                               barrier_cut;
  wire                               global_start;
  wire    [           NUM_CORES-1:0] reported;
  wire    [           NUM_CORES-1:0] core_repaired;
  wire    [           NUM_CORES-1:0] core_declined;
  wire    [           NUM_CORES-1:0] core_failed;
  wire    [           NUM_CORES-1:0] core_candidate;
  wire    [           NUM_CORES-1:0] core_host_allowed;
  wire    [           NUM_CORES-1:0] core_diag;
  wire    [           NUM_CORES-1:0] core_task_ended;
  wire    [NUM_CORES*PROGRESS_W-1:0] core_progress;
  wire    [           NUM_CORES-1:0] core_progress_write;
  wire    [           NUM_CORES-1:0] use_global;
  wire    [           NUM_CORES-1:0] local_xfer_valid;
  wire    [        NUM_CORES*32-1:0] local_xfer_source;
  wire    [        NUM_CORES*32-1:0] local_xfer_destination;
  wire    [        NUM_CORES*32-1:0] local_xfer_length;
  wire    [           NUM_CORES-1:0] local_engine_start;
  wire    [        NUM_CORES*11-1:0] local_engine_length;
  wire    [           NUM_CORES-1:0] task_valid;
  wire    [              WORD_W-1:0] header_count;
  wire                               header_large;
  wire    [               LEN_W-1:0] boundary_len;
  wire    [               LEN_W-1:0] left_len;
  wire    [               LEN_W-1:0] fetch_len;
  wire                               all_ended;
  wire                               unused_inputs;

  wire                               global_xfer_valid;
  wire    [              WORD_W-1:0] global_xfer_source;
  wire    [              WORD_W-1:0] global_xfer_destination;
  wire    [              WORD_W-1:0] global_xfer_length;
  wire                               global_engine_start;
  wire    [                     2:0] global_engine_target;
  wire    [                    10:0] global_engine_length;
  wire    [                     2:0] master;
  wire                               master_valid;
  wire    [                     3:0] elections;
  wire                               electing;
  wire                               global_busy;
  wire                               global_done;
  wire    [           NUM_CORES-1:0] global_set_done;
  wire    [           NUM_CORES-1:0] global_set_failed;
  wire    [           NUM_CORES-1:0] global_revoke;
  wire                               global_assign_write;
  wire    [                     2:0] global_assign_core;
  wire    [                     2:0] global_assign_task;
  wire    [           NUM_CORES-1:0] global_drop_core;
  wire    [           NUM_CORES-1:0] global_task_unassign;
  wire                               global_progress_write;
  wire    [                     2:0] global_progress_task;
  wire    [                     2:0] global_progress_value;

  integer                            task_index;
  integer                            core_index;
  integer                            other_index;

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
  assign boot_begin = boot_start || fetch_start;
  assign release_now = (global_reg == G_RELEASE);
  assign barrier_cut = (global_reg == G_BARRIER);
  assign global_start = (global_reg == G_GLOBAL_START);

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
          global_next = G_LIMITS;
        end
      end
      G_LIMITS: begin
        global_next = G_LOCAL;
      end
      G_LOCAL: begin
        if ((&reported) || barrier_expired_reg) begin
          global_next = G_BARRIER;
        end
      end
      G_BARRIER: begin
        global_next = G_DRAIN;
      end
      G_DRAIN: begin
        if ((abort_owed_reg | stop_abort_reg) == {NUM_CORES{1'b0}}) begin
          global_next = G_GLOBAL_START;
        end
      end
      G_GLOBAL_START: begin
        global_next = G_GLOBAL;
      end
      G_GLOBAL: begin
        if (global_done) begin
          global_next = G_RELEASE;
        end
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

  // image limits of each task, registered ahead of their use
  genvar gt;
  generate
    for (gt = 0; gt < NUM_CORES; gt = gt + 1) begin : g_limits
      localparam integer PROG_LEN_AT = WORD_W * (8 * gt + 1);
      localparam integer DATA_LEN_AT = WORD_W * (8 * gt + 3);
      localparam integer DATA_DST_AT = WORD_W * (8 * gt + 4);
      wire [WORD_W-1:0] prog_len = task_table[PROG_LEN_AT+:WORD_W];
      wire [WORD_W-1:0] data_len = task_table[DATA_LEN_AT+:WORD_W];
      wire [WORD_W-1:0] data_dst = task_table[DATA_DST_AT+:WORD_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          limits_ok_reg[gt] <= 1'b0;
        end else begin
          limits_ok_reg[gt] <= (prog_len <= PROG_LIMIT) && (data_len[3:0] == 4'd0) && (data_dst[3:0] == 4'd0) &&
              (({1'b0, data_dst} + {1'b0, data_len}) <= DATA_LIMIT);
        end
      end
    end
  endgenerate

  // task placement as boot goes on
  always @(*) begin
    assigned_next     = assigned_reg;
    task_of_core_next = task_of_core_reg;
    task_halted       = {NUM_CORES{1'b0}};
    task_unassign     = global_task_unassign;
    progress_next     = progress_reg;
    core_of_task      = {(NUM_CORES * TASK_W) {1'b0}};
    task_hosted       = {NUM_CORES{1'b0}};

    if ((global_reg == G_CHECK) && !table_invalid) begin
      assigned_next     = check_assigned;
      task_of_core_next = check_task_of_core;
    end

    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      for (task_index = 0; task_index < NUM_CORES; task_index = task_index + 1) begin
        if (assigned_reg[core_index] &&
            (task_of_core_reg[TASK_W*core_index+:TASK_W] == task_index[TASK_W-1:0])) begin
          core_of_task[TASK_W*task_index+:TASK_W] = core_index[TASK_W-1:0];
          task_hosted[task_index] = 1'b1;
          if (core_task_ended[core_index]) begin
            task_halted[task_index] = 1'b1;
          end
          if ((global_reg == G_LIMITS) && !limits_ok_reg[task_index]) begin
            task_unassign[task_index] = 1'b1;
            assigned_next[core_index] = 1'b0;
          end
          if (release_now && (core_failed[core_index] || core_declined[core_index])) begin
            task_unassign[task_index] = 1'b1;
            assigned_next[core_index] = 1'b0;
          end
          if (core_progress_write[core_index]) begin
            progress_next[PROGRESS_W*task_index+:PROGRESS_W] =
                core_progress[PROGRESS_W*core_index+:PROGRESS_W];
          end
        end
      end

      if (global_drop_core[core_index]) begin
        assigned_next[core_index] = 1'b0;
      end
      if (global_assign_write && (global_assign_core == core_index[TASK_W-1:0])) begin
        assigned_next[core_index] = 1'b1;
        task_of_core_next[TASK_W*core_index+:TASK_W] = global_assign_task;
      end
    end

    for (task_index = 0; task_index < NUM_CORES; task_index = task_index + 1) begin
      if (global_progress_write && (global_progress_task == task_index[TASK_W-1:0])) begin
        progress_next[PROGRESS_W*task_index+:PROGRESS_W] = global_progress_value;
      end
    end

    spares_count = 4'd0;
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      spares_count = spares_count + {3'd0, core_diag[core_index] && !assigned_next[core_index]};
    end

    task_released_next = {NUM_CORES{1'b0}};
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      for (task_index = 0; task_index < NUM_CORES; task_index = task_index + 1) begin
        if (assigned_next[core_index] &&
            (task_of_core_next[TASK_W*core_index+:TASK_W] == task_index[TASK_W-1:0])) begin
          task_released_next[task_index] = 1'b1;
        end
      end
    end
  end

  assign task_valid = task_hosted & ~unassigned_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      assigned_reg      <= {NUM_CORES{1'b0}};
      task_of_core_reg  <= {(NUM_CORES * TASK_W) {1'b0}};
      task_released_reg <= {NUM_CORES{1'b0}};
      tasks_ended_reg   <= {NUM_CORES{1'b0}};
      unassigned_reg    <= {NUM_CORES{1'b0}};
      progress_reg      <= {NUM_CORES{`PG_PROGRESS_NONE}};
    end else if (boot_begin) begin
      assigned_reg      <= {NUM_CORES{1'b0}};
      task_released_reg <= {NUM_CORES{1'b0}};
      tasks_ended_reg   <= {NUM_CORES{1'b0}};
      unassigned_reg    <= {NUM_CORES{1'b0}};
      progress_reg      <= {NUM_CORES{`PG_PROGRESS_NONE}};
    end else begin
      assigned_reg     <= assigned_next;
      task_of_core_reg <= task_of_core_next;
      if (release_now) begin
        task_released_reg <= task_released_next;
      end
      tasks_ended_reg <= tasks_ended_reg | task_halted;
      unassigned_reg  <= unassigned_reg | task_unassign;
      progress_reg    <= progress_next;
    end
  end

  // transfer aborts of the cores stopped at the barrier and of a revoked master
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_abort_reg <= {NUM_CORES{1'b0}};
      abort_owed_reg <= {NUM_CORES{1'b0}};
    end else begin
      stop_abort_reg <= barrier_cut ? ~reported : {NUM_CORES{1'b0}};
      abort_owed_reg <= (abort_owed_reg & ~xfer_aborted) | xfer_abort;
    end
  end

  assign xfer_abort = stop_abort_reg | global_revoke;

  // boot status and events
  assign all_ended = (task_released_reg != {NUM_CORES{1'b0}}) &&
      ((tasks_ended_reg & task_released_reg) == task_released_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      failed_reg          <= 1'b0;
      done_reg            <= 1'b0;
      cycles_reg          <= {WORD_W{1'b0}};
      barrier_expired_reg <= 1'b0;
      phase_reg           <= `PG_PHASE_IDLE;
      spares_reg          <= 4'd0;
      event_done_reg      <= 1'b0;
      event_error_reg     <= 1'b0;
      event_ended_reg     <= 1'b0;
      all_ended_reg       <= 1'b0;
    end else begin
      event_done_reg      <= 1'b0;
      event_error_reg     <= 1'b0;
      all_ended_reg       <= all_ended;
      event_ended_reg     <= all_ended && !all_ended_reg;
      barrier_expired_reg <= (global_reg == G_LOCAL) && (cycles_reg >= barrier_limit);

      if (boot_begin) begin
        failed_reg <= 1'b0;
        done_reg   <= 1'b0;
        cycles_reg <= {{(WORD_W - 1) {1'b0}}, 1'b1};
        phase_reg  <= `PG_PHASE_LOCAL;
      end else if (boot_busy) begin
        cycles_reg <= cycles_reg + 1'b1;
      end

      if ((global_reg == G_BARRIER) || electing) begin
        phase_reg <= `PG_PHASE_ELECTION;
      end else if ((global_reg == G_GLOBAL) && global_busy) begin
        phase_reg <= `PG_PHASE_GLOBAL;
      end

      // a task left without a core is reported at release
      if (release_now) begin
        phase_reg       <= `PG_PHASE_RELEASED;
        spares_reg      <= spares_count;
        done_reg        <= 1'b1;
        failed_reg      <= ((unassigned_reg | task_unassign) != {NUM_CORES{1'b0}});
        event_done_reg  <= 1'b1;
        event_error_reg <= ((unassigned_reg | task_unassign) != {NUM_CORES{1'b0}});
      end

      if (global_reg == G_ABORT) begin
        phase_reg       <= `PG_PHASE_IDLE;
        failed_reg      <= 1'b1;
        event_error_reg <= 1'b1;
      end
    end
  end

  // task index of each core from the remap table, the lowest task when several name it
  always @(*) begin
    core_task_next = {(NUM_CORES * TASK_W) {1'b0}};
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      for (task_index = NUM_CORES - 1; task_index >= 0; task_index = task_index - 1) begin
        if ((task_index < num_tasks) &&
            (remap_core[TASK_W*task_index+:TASK_W] == core_index[TASK_W-1:0])) begin
          core_task_next[TASK_W*core_index+:TASK_W] = task_index[TASK_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      core_task_reg <= {(NUM_CORES * TASK_W) {1'b0}};
    end else begin
      core_task_reg <= core_task_next;
    end
  end

  // local phase of every core
  genvar gk;
  generate
    for (gk = 0; gk < NUM_CORES; gk = gk + 1) begin : g_core
      wire [TASK_W-1:0] task_id = task_of_core_reg[TASK_W*gk+:TASK_W];
      wire [WORD_W-1:0] required = task_table[WORD_W*{task_id, `PG_TASK_REQ}+:WORD_W];
      wire [WORD_W-1:0] entry_word = task_table[WORD_W*{task_id, `PG_TASK_ENTRY}+:WORD_W];
      wire [3:0] status;
      wire unused_task_bits;

      pg_coord_local #(
          .CORE_ID(gk)
      ) u_local (
          .clk                 (clk),
          .rst_n               (rst_n),
          .boot_begin          (boot_begin),
          .boot_abort          (global_reg == G_ABORT),
          .boot_busy           (boot_busy),
          .local_go            (global_reg == G_LOCAL),
          .barrier_cut         (barrier_cut),
          .release_now         (release_now),
          .selftest_enable     (repair_cfg[0]),
          .rebind_enable       (repair_cfg[1]),
          .assigned            (assigned_reg[gk]),
          .required            (required[3:0]),
          .prog_addr           (task_table[WORD_W*{task_id, `PG_TASK_PROG_ADDR}+:WORD_W]),
          .prog_len            (task_table[WORD_W*{task_id, `PG_TASK_PROG_LEN}+:WORD_W]),
          .data_addr           (task_table[WORD_W*{task_id, `PG_TASK_DATA_ADDR}+:WORD_W]),
          .data_len            (task_table[WORD_W*{task_id, `PG_TASK_DATA_LEN}+:WORD_W]),
          .data_dst            (task_table[WORD_W*{task_id, `PG_TASK_DATA_DST}+:WORD_W]),
          .class_healthy       (class_healthy[4*gk+:4]),
          .fmap_empty          (fmap_empty[gk]),
          .set_done            (global_set_done[gk]),
          .set_failed          (global_set_failed[gk]),
          .revoke              (global_revoke[gk]),
          .selftest_start      (selftest_start[gk]),
          .selftest_done       (selftest_done[gk]),
          .diag_done           (diag_done[gk]),
          .guard_start         (guard_start[gk]),
          .guard_done          (guard_done[gk]),
          .guard_port_pass     (guard_port_pass[gk]),
          .key_done            (key_done[gk]),
          .kat_start           (engine_kat_start[gk]),
          .kat_done            (engine_kat_done[gk]),
          .kat_pass            (engine_kat_pass[gk]),
          .engine_start        (local_engine_start[gk]),
          .engine_length       (local_engine_length[11*gk+:11]),
          .engine_done         (engine_done[gk]),
          .engine_error        (engine_error[gk]),
          .xfer_valid          (local_xfer_valid[gk]),
          .xfer_ready          (xfer_direct_ready[gk]),
          .xfer_source         (local_xfer_source[WORD_W*gk+:WORD_W]),
          .xfer_destination    (local_xfer_destination[WORD_W*gk+:WORD_W]),
          .xfer_length         (local_xfer_length[WORD_W*gk+:WORD_W]),
          .xfer_done           (xfer_event_done[gk]),
          .xfer_error          (xfer_event_error[gk]),
          .repair_ctrl_selftest(repair_ctrl_selftest[gk]),
          .repair_ctrl_rebind  (repair_ctrl_rebind[gk]),
          .rebind_length       (rebind_length[11*gk+:11]),
          .repair_status       (status),
          .host_run            (host_run[gk]),
          .debug_hold          (debug_hold[gk]),
          .core_start_request  (core_start_request[gk]),
          .core_halt_request   (core_halt_request[gk]),
          .core_entry_value    (core_entry_value[`PG_PC_W*gk+:`PG_PC_W]),
          .task_entry          (entry_word[`PG_PC_W-1:0]),
          .core_running        (core_running[gk]),
          .core_halted         (core_halted[gk]),
          .core_exception      (core_exception[gk]),
          .core_cause          (core_cause[4*gk+:4]),
          .core_start          (core_start[gk]),
          .core_entry          (core_entry[`PG_PC_W*gk+:`PG_PC_W]),
          .core_halt_req       (core_halt_req[gk]),
          .entry_write         (entry_write[gk]),
          .state_code          (core_state[`PG_STATE_W*gk+:`PG_STATE_W]),
          .reported            (reported[gk]),
          .repaired            (core_repaired[gk]),
          .declined            (core_declined[gk]),
          .failed              (core_failed[gk]),
          .candidate           (core_candidate[gk]),
          .host_allowed        (core_host_allowed[gk]),
          .defect_flags        (defect_flags[4*gk+:4]),
          .rights_local        (rights_local[gk]),
          .rights_own_ptcm     (rights_own_ptcm[gk]),
          .rights_host         (rights_host[gk]),
          .task_ended          (core_task_ended[gk]),
          .progress_write      (core_progress_write[gk]),
          .progress_value      (core_progress[PROGRESS_W*gk+:PROGRESS_W])
      );

      assign core_diag[gk] = defect_flags[4*gk];
      assign repair_status[4*gk+:4] = status;
      assign entry_value[`PG_PC_W*gk+:`PG_PC_W] = core_entry[`PG_PC_W*gk+:`PG_PC_W];
      assign core_task_id[TASK_W*gk+:TASK_W] = core_task_reg[TASK_W*gk+:TASK_W];

      // the master's transfer controller and engine serve the global phase
      assign use_global[gk] = master_valid && (master == gk) && (global_reg == G_GLOBAL);
      assign rights_master[gk] = use_global[gk] && global_busy && !electing;

      assign xfer_direct_valid[gk] = local_xfer_valid[gk] || (use_global[gk] && global_xfer_valid);
      assign xfer_direct_source[WORD_W*gk+:WORD_W] =
          use_global[gk] ? global_xfer_source : local_xfer_source[WORD_W*gk+:WORD_W];
      assign xfer_direct_destination[WORD_W*gk+:WORD_W] =
          use_global[gk] ? global_xfer_destination : local_xfer_destination[WORD_W*gk+:WORD_W];
      assign xfer_direct_length[WORD_W*gk+:WORD_W] =
          use_global[gk] ? global_xfer_length : local_xfer_length[WORD_W*gk+:WORD_W];

      // target and length hold after the start, so a revoked master's engine keeps its job
      assign engine_start[gk] = local_engine_start[gk] || (use_global[gk] && global_engine_start);
      assign engine_target[TASK_W*gk+:TASK_W] = local_engine_start[gk] ? gk[TASK_W-1:0] :
          (use_global[gk] && global_engine_start) ? global_engine_target : engine_target_reg[TASK_W*gk+:TASK_W];
      assign engine_length[11*gk+:11] = local_engine_start[gk] ? local_engine_length[11*gk+:11] :
          (use_global[gk] && global_engine_start) ? global_engine_length : engine_length_reg[11*gk+:11];

      always @(posedge clk) begin
        if (!rst_n) begin
          engine_target_reg[TASK_W*gk+:TASK_W] <= gk[TASK_W-1:0];
          engine_length_reg[11*gk+:11] <= 11'd0;
        end else if (engine_start[gk]) begin
          engine_target_reg[TASK_W*gk+:TASK_W] <= engine_target[TASK_W*gk+:TASK_W];
          engine_length_reg[11*gk+:11] <= engine_length[11*gk+:11];
        end
      end

      assign unused_task_bits = ^{entry_word[WORD_W-1:`PG_PC_W], required[WORD_W-1:4]};
    end

    for (gt = 0; gt < NUM_CORES; gt = gt + 1) begin : g_task
      assign task_state[4*gt+:4] = {unassigned_reg[gt], progress_reg[PROGRESS_W*gt+:PROGRESS_W]};
    end
  endgenerate

  // election and global phase
  pg_coord_global #(
      .NUM_CORES(NUM_CORES)
  ) u_global (
      .clk              (clk),
      .rst_n            (rst_n),
      .boot_begin       (boot_begin),
      .start            (global_start),
      .rebind_enable    (repair_cfg[1]),
      .watchdog_limit   (watchdog_limit),
      .task_valid       (task_valid),
      .task_core        (core_of_task),
      .task_table       (task_table),
      .core_assigned    (assigned_reg),
      .core_task        (task_of_core_reg),
      .core_repaired    (core_repaired),
      .core_declined    (core_declined),
      .core_failed      (core_failed),
      .core_candidate   (core_candidate),
      .core_host_allowed(core_host_allowed),
      .class_healthy    (class_healthy),
      .fmap_empty       (fmap_empty),
      .xfer_ready       (xfer_direct_ready),
      .xfer_done        (xfer_event_done),
      .xfer_error       (xfer_event_error),
      .xfer_aborted     (xfer_aborted),
      .engine_done      (engine_done),
      .engine_error     (engine_error),
      .engine_progress  (engine_progress),
      .repair_progress  (repair_progress),
      .xfer_valid       (global_xfer_valid),
      .xfer_source      (global_xfer_source),
      .xfer_destination (global_xfer_destination),
      .xfer_length      (global_xfer_length),
      .engine_start     (global_engine_start),
      .engine_target    (global_engine_target),
      .engine_length    (global_engine_length),
      .master           (master),
      .master_valid     (master_valid),
      .elections        (elections),
      .electing         (electing),
      .busy             (global_busy),
      .done             (global_done),
      .set_done         (global_set_done),
      .set_failed       (global_set_failed),
      .revoke           (global_revoke),
      .assign_write     (global_assign_write),
      .assign_core      (global_assign_core),
      .assign_task      (global_assign_task),
      .drop_core        (global_drop_core),
      .task_unassign    (global_task_unassign),
      .progress_write   (global_progress_write),
      .progress_task    (global_progress_task),
      .progress_value   (global_progress_value),
      .remap_write      (remap_write),
      .remap_task       (remap_task),
      .remap_value      (remap_value)
  );

  assign unused_inputs     = ^{boot_table[3:0], remap_core, engine_busy, UNIT_OPS};

  assign fetch_req_valid   = (global_reg == G_FETCH_HEADER) || (global_reg == G_FETCH_ENTRIES);
  assign fetch_req_addr    = {fetch_addr_reg, 4'b0000};
  assign fetch_req_len     = fetch_len;
  assign num_tasks_write   = num_tasks_write_reg;
  assign num_tasks_value   = num_tasks_value_reg;
  assign table_write       = table_write_reg;
  assign table_write_beat  = table_beat_reg;
  assign table_write_data  = table_data_reg;
  assign boot_busy         = (global_reg != G_IDLE) && (global_reg != G_STARTUP);
  assign boot_running      = boot_busy;
  assign boot_done         = done_reg;
  assign boot_error        = failed_reg;
  assign tasks_ended       = tasks_ended_reg;
  assign boot_cycles       = cycles_reg;
  assign coord_status      = {elections, spares_reg, 1'b0, phase_reg, master_valid, master};
  assign event_boot_done   = event_done_reg;
  assign event_boot_error  = event_error_reg;
  assign event_tasks_ended = event_ended_reg;

endmodule
