`include "pg_defs.vh"

module pg_coord_global #(
    parameter NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire        boot_begin,
    input wire        start,
    input wire        rebind_enable,
    input wire [31:0] watchdog_limit,

    input wire [  NUM_CORES-1:0] task_valid,
    input wire [NUM_CORES*3-1:0] task_core,
    input wire [      8*256-1:0] task_table,

    input wire [  NUM_CORES-1:0] core_assigned,
    input wire [NUM_CORES*3-1:0] core_task,
    input wire [  NUM_CORES-1:0] core_repaired,
    input wire [  NUM_CORES-1:0] core_declined,
    input wire [  NUM_CORES-1:0] core_failed,
    input wire [  NUM_CORES-1:0] core_candidate,
    input wire [  NUM_CORES-1:0] core_host_allowed,
    input wire [NUM_CORES*4-1:0] class_healthy,
    input wire [  NUM_CORES-1:0] fmap_empty,

    input wire [NUM_CORES-1:0] xfer_ready,
    input wire [NUM_CORES-1:0] xfer_done,
    input wire [NUM_CORES-1:0] xfer_error,
    input wire [NUM_CORES-1:0] xfer_aborted,
    input wire [NUM_CORES-1:0] engine_done,
    input wire [NUM_CORES-1:0] engine_error,
    input wire [NUM_CORES-1:0] engine_progress,
    input wire [NUM_CORES-1:0] repair_progress,

    output wire        xfer_valid,
    output wire [31:0] xfer_source,
    output wire [31:0] xfer_destination,
    output wire [31:0] xfer_length,
    output wire        engine_start,
    output wire [ 2:0] engine_target,
    output wire [10:0] engine_length,

    output wire [2:0] master,
    output wire       master_valid,
    output wire [3:0] elections,
    output wire       electing,
    output wire       busy,
    output wire       done,

    output wire [NUM_CORES-1:0] set_done,
    output wire [NUM_CORES-1:0] set_failed,
    output wire [NUM_CORES-1:0] revoke,
    output wire                 assign_write,
    output wire [          2:0] assign_core,
    output wire [          2:0] assign_task,
    output wire [NUM_CORES-1:0] drop_core,
    output wire [NUM_CORES-1:0] task_unassign,
    output wire                 progress_write,
    output wire [          2:0] progress_task,
    output wire [          2:0] progress_value,
    output wire                 remap_write,
    output wire [          2:0] remap_task,
    output wire [          2:0] remap_value
);

  localparam WORD_W = 32;
  localparam IDX_W = 3;
  localparam [IDX_W-1:0] LAST = NUM_CORES[IDX_W-1:0] - 3'd1;

  localparam STATE_W = 5;
  localparam [STATE_W-1:0] S_IDLE = 5'd0;
  localparam [STATE_W-1:0] S_ELECT = 5'd1;
  localparam [STATE_W-1:0] S_SCAN = 5'd2;
  localparam [STATE_W-1:0] S_FOREIGN = 5'd3;
  localparam [STATE_W-1:0] S_HOST = 5'd4;
  localparam [STATE_W-1:0] S_CHOOSE = 5'd5;
  localparam [STATE_W-1:0] S_PROGRAM = 5'd6;
  localparam [STATE_W-1:0] S_PROGRAM_WAIT = 5'd7;
  localparam [STATE_W-1:0] S_DATA = 5'd8;
  localparam [STATE_W-1:0] S_DATA_WAIT = 5'd9;
  localparam [STATE_W-1:0] S_REBIND = 5'd10;
  localparam [STATE_W-1:0] S_REBIND_WAIT = 5'd11;
  localparam [STATE_W-1:0] S_NEXT_JOB = 5'd12;
  localparam [STATE_W-1:0] S_COMMIT = 5'd13;
  localparam [STATE_W-1:0] S_COMMIT_SWAP = 5'd14;
  localparam [STATE_W-1:0] S_FINISH = 5'd15;
  localparam [STATE_W-1:0] S_ABORT_WAIT = 5'd16;

  // kind of the work item
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] K_FOREIGN = 2'd0;
  localparam [KIND_W-1:0] K_SPARE = 2'd1;
  localparam [KIND_W-1:0] K_SWAP = 2'd2;

  reg     [  STATE_W-1:0] state_reg;
  reg     [  STATE_W-1:0] state_next;
  reg     [    IDX_W-1:0] item_reg;
  reg                     pass_reg;
  reg                     no_master_reg;
  reg     [    IDX_W-1:0] master_reg;
  reg                     master_valid_reg;
  reg     [          3:0] elections_reg;
  reg     [   KIND_W-1:0] kind_reg;
  reg     [    IDX_W-1:0] failed_core_reg;
  reg     [    IDX_W-1:0] job_task_reg;
  reg     [    IDX_W-1:0] job_core_reg;
  reg     [    IDX_W-1:0] other_task_reg;
  reg                     second_reg;
  reg                     redo_reg;
  reg     [NUM_CORES-1:0] spare_reg;
  reg     [NUM_CORES-1:0] deposed_reg;
  reg     [NUM_CORES-1:0] partner_reg;
  reg                     engine_start_reg;
  reg     [         10:0] engine_length_reg;
  reg     [   WORD_W-1:0] watchdog_reg;
  reg                     expired_reg;
  reg                     done_reg;

  reg     [NUM_CORES-1:0] set_done_reg;
  reg     [NUM_CORES-1:0] set_failed_reg;
  reg     [NUM_CORES-1:0] revoke_reg;
  reg                     assign_write_reg;
  reg     [    IDX_W-1:0] assign_core_reg;
  reg     [    IDX_W-1:0] assign_task_reg;
  reg     [NUM_CORES-1:0] drop_core_reg;
  reg     [NUM_CORES-1:0] task_unassign_reg;
  reg                     progress_write_reg;
  reg     [    IDX_W-1:0] progress_task_reg;
  reg     [          2:0] progress_value_reg;
  reg                     remap_write_reg;
  reg     [    IDX_W-1:0] remap_task_reg;
  reg     [    IDX_W-1:0] remap_value_reg;

  reg     [NUM_CORES-1:0] spare_mask;
  reg     [NUM_CORES-1:0] partner_mask;
  reg     [    IDX_W-1:0] spare_pick;
  reg     [    IDX_W-1:0] partner_pick;
  reg     [    IDX_W-1:0] elect_pick;
  reg                     elect_found;
  reg                     any_work;

  wire    [    IDX_W-1:0] item_core;
  wire    [          3:0] item_required;
  wire                    item_work;
  wire                    item_classes_ok;
  wire                    last_item;
  wire    [NUM_CORES-1:0] preferred;
  wire    [NUM_CORES-1:0] eligible;
  wire    [   WORD_W-1:0] job_prog_addr;
  wire    [   WORD_W-1:0] job_prog_len;
  wire    [   WORD_W-1:0] job_data_addr;
  wire    [   WORD_W-1:0] job_data_len;
  wire    [   WORD_W-1:0] job_data_dst;
  wire                    watching;
  wire                    master_progress;
  wire                    master_xfer_ready;
  wire                    master_xfer_done;
  wire                    master_xfer_error;
  wire                    master_xfer_aborted;
  wire                    master_engine_done;
  wire                    master_engine_error;
  wire                    master_lost;
  wire    [    IDX_W-1:0] partner_task;
  wire    [    IDX_W-1:0] host_core;
  wire                    unused_inputs;

  integer                 core_index;
  integer                 task_index;

  function pick;
    input [NUM_CORES-1:0] vector;
    input [IDX_W-1:0] index;
    integer entry;
    begin
      pick = 1'b0;
      for (entry = 0; entry < NUM_CORES; entry = entry + 1) begin
        if (index == entry[IDX_W-1:0]) begin
          pick = vector[entry];
        end
      end
    end
  endfunction

  function [IDX_W-1:0] pick3;
    input [NUM_CORES*IDX_W-1:0] vector;
    input [IDX_W-1:0] index;
    integer entry;
    begin
      pick3 = {IDX_W{1'b0}};
      for (entry = 0; entry < NUM_CORES; entry = entry + 1) begin
        if (index == entry[IDX_W-1:0]) begin
          pick3 = vector[IDX_W*entry+:IDX_W];
        end
      end
    end
  endfunction

  function [3:0] pick4;
    input [NUM_CORES*4-1:0] vector;
    input [IDX_W-1:0] index;
    integer entry;
    begin
      pick4 = 4'd0;
      for (entry = 0; entry < NUM_CORES; entry = entry + 1) begin
        if (index == entry[IDX_W-1:0]) begin
          pick4 = vector[4*entry+:4];
        end
      end
    end
  endfunction

  function [NUM_CORES-1:0] onehot;
    input [IDX_W-1:0] index;
    integer entry;
    begin
      for (entry = 0; entry < NUM_CORES; entry = entry + 1) begin
        onehot[entry] = (index == entry[IDX_W-1:0]);
      end
    end
  endfunction

  function [3:0] required_of;
    input [8*256-1:0] table_words;
    input [IDX_W-1:0] task_id;
    begin
      required_of = table_words[WORD_W*{task_id, `PG_TASK_REQ}+:4];
    end
  endfunction

  function [IDX_W-1:0] lowest;
    input [NUM_CORES-1:0] mask;
    integer index;
    begin
      lowest = {IDX_W{1'b0}};
      for (index = NUM_CORES - 1; index >= 0; index = index - 1) begin
        if (mask[index]) begin
          lowest = index[IDX_W-1:0];
        end
      end
    end
  endfunction

  assign item_core = pick3(task_core, item_reg);
  assign item_required = required_of(task_table, item_reg);
  assign item_work = pick(
      task_valid, item_reg
  ) && (pass_reg ? pick(
      core_failed, item_core
  ) : pick(
      core_declined, item_core
  ));
  assign item_classes_ok = (item_required & ~pick4(class_healthy, item_core)) == 4'd0;
  assign last_item = (item_reg == LAST);

  assign job_prog_addr = task_table[WORD_W*{job_task_reg, `PG_TASK_PROG_ADDR}+:WORD_W];
  assign job_prog_len = task_table[WORD_W*{job_task_reg, `PG_TASK_PROG_LEN}+:WORD_W];
  assign job_data_addr = task_table[WORD_W*{job_task_reg, `PG_TASK_DATA_ADDR}+:WORD_W];
  assign job_data_len = task_table[WORD_W*{job_task_reg, `PG_TASK_DATA_LEN}+:WORD_W];
  assign job_data_dst = task_table[WORD_W*{job_task_reg, `PG_TASK_DATA_DST}+:WORD_W];

  assign master_xfer_ready = pick(xfer_ready, master_reg);
  assign master_xfer_done = pick(xfer_done, master_reg);
  assign master_xfer_error = pick(xfer_error, master_reg);
  assign master_xfer_aborted = pick(xfer_aborted, master_reg);
  assign master_engine_done = pick(engine_done, master_reg);
  assign master_engine_error = pick(engine_error, master_reg) && !engine_start_reg;
  assign master_progress = pick(repair_progress, master_reg) || pick(engine_progress, master_reg);

  // self-repair done cores are preferred as master, and a deposed master never returns
  assign eligible = core_candidate & ~deposed_reg;
  assign preferred = eligible & core_repaired;

  always @(*) begin
    any_work = 1'b0;
    for (task_index = 0; task_index < NUM_CORES; task_index = task_index + 1) begin
      if (task_valid[task_index] && (pick(
              core_failed, task_core[IDX_W*task_index+:IDX_W]
          ) || pick(
              core_declined, task_core[IDX_W*task_index+:IDX_W]
          ))) begin
        any_work = 1'b1;
      end
    end
    elect_found = (eligible != {NUM_CORES{1'b0}});
    elect_pick  = (preferred != {NUM_CORES{1'b0}}) ? lowest(preferred) : lowest(eligible);
  end

  // hosts for the failed core's task: spares, then swap partners
  always @(*) begin
    spare_mask   = {NUM_CORES{1'b0}};
    partner_mask = {NUM_CORES{1'b0}};
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      if (((item_required & ~class_healthy[4*core_index+:4]) == 4'd0) && core_host_allowed[core_index]) begin
        if (!core_assigned[core_index] && !core_failed[core_index]) begin
          spare_mask[core_index] = 1'b1;
        end
        if (core_assigned[core_index] && core_repaired[core_index] && pick(
                core_host_allowed, item_core
            ) && ((required_of(
                task_table, core_task[IDX_W*core_index+:IDX_W]
            ) & ~pick4(
                class_healthy, item_core
            )) == 4'd0)) begin
          partner_mask[core_index] = 1'b1;
        end
      end
    end
    spare_pick   = lowest(spare_reg);
    partner_pick = lowest(partner_reg);
  end

  assign partner_task = pick3(core_task, partner_pick);
  assign host_core = (kind_reg == K_SWAP) ? partner_pick : job_core_reg;

  // a stalled or failing master gives up its role
  assign watching = (state_reg == S_PROGRAM) || (state_reg == S_PROGRAM_WAIT) || (state_reg == S_DATA) ||
      (state_reg == S_DATA_WAIT) || (state_reg == S_REBIND_WAIT);
  assign master_lost = (watching && expired_reg) ||
      (((state_reg == S_PROGRAM_WAIT) || (state_reg == S_DATA_WAIT)) && master_xfer_error) ||
      ((state_reg == S_REBIND_WAIT) && master_engine_error);

  always @(*) begin
    state_next = state_reg;
    if (start) begin
      state_next = any_work ? S_ELECT : S_FINISH;
    end else if (master_lost) begin
      state_next = S_ABORT_WAIT;
    end else begin
      case (state_reg)
        // the revoked master's transfer controller must be quiet before another master loads a core
        S_ABORT_WAIT: begin
          if (master_xfer_aborted) begin
            state_next = S_ELECT;
          end
        end
        S_ELECT: begin
          state_next = S_SCAN;
        end
        S_SCAN: begin
          if (item_work && !no_master_reg) begin
            state_next = !pass_reg ? S_FOREIGN : redo_reg ? S_CHOOSE : S_HOST;
          end else if (last_item && pass_reg) begin
            state_next = S_FINISH;
          end
        end
        S_FOREIGN: begin
          if (!item_classes_ok) begin
            state_next = (last_item && pass_reg) ? S_FINISH : S_SCAN;
          end else begin
            state_next = S_PROGRAM;
          end
        end
        S_HOST: begin
          state_next = S_CHOOSE;
        end
        S_CHOOSE: begin
          if ((spare_reg != {NUM_CORES{1'b0}}) || (partner_reg != {NUM_CORES{1'b0}})) begin
            state_next = S_PROGRAM;
          end else begin
            state_next = last_item ? S_FINISH : S_SCAN;
          end
        end
        S_PROGRAM: begin
          if (master_xfer_ready) begin
            state_next = S_PROGRAM_WAIT;
          end
        end
        S_PROGRAM_WAIT: begin
          if (master_xfer_done) begin
            state_next = S_DATA;
          end
        end
        S_DATA: begin
          if (master_xfer_ready) begin
            state_next = S_DATA_WAIT;
          end
        end
        S_DATA_WAIT: begin
          if (master_xfer_done) begin
            state_next = S_REBIND;
          end
        end
        S_REBIND: begin
          state_next = (rebind_enable && !pick(fmap_empty, job_core_reg)) ? S_REBIND_WAIT :
              S_NEXT_JOB;
        end
        S_REBIND_WAIT: begin
          if (master_engine_done) begin
            state_next = S_NEXT_JOB;
          end
        end
        S_NEXT_JOB: begin
          state_next = second_reg ? S_PROGRAM : S_COMMIT;
        end
        S_COMMIT: begin
          if (kind_reg == K_SWAP) begin
            state_next = S_COMMIT_SWAP;
          end else begin
            state_next = (last_item && pass_reg) ? S_FINISH : S_SCAN;
          end
        end
        S_COMMIT_SWAP: begin
          state_next = last_item ? S_FINISH : S_SCAN;
        end
        S_FINISH: begin
          state_next = S_IDLE;
        end
        default: begin
          state_next = state_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // election, item walk and jobs
  always @(posedge clk) begin
    if (!rst_n) begin
      item_reg          <= {IDX_W{1'b0}};
      pass_reg          <= 1'b0;
      no_master_reg     <= 1'b0;
      master_reg        <= {IDX_W{1'b0}};
      master_valid_reg  <= 1'b0;
      elections_reg     <= 4'd0;
      kind_reg          <= K_FOREIGN;
      failed_core_reg   <= {IDX_W{1'b0}};
      job_task_reg      <= {IDX_W{1'b0}};
      job_core_reg      <= {IDX_W{1'b0}};
      other_task_reg    <= {IDX_W{1'b0}};
      second_reg        <= 1'b0;
      redo_reg          <= 1'b0;
      spare_reg         <= {NUM_CORES{1'b0}};
      partner_reg       <= {NUM_CORES{1'b0}};
      deposed_reg       <= {NUM_CORES{1'b0}};
      engine_start_reg  <= 1'b0;
      engine_length_reg <= 11'd0;
      done_reg          <= 1'b0;
    end else begin
      engine_start_reg <= 1'b0;
      done_reg         <= (state_reg == S_FINISH);

      // no master from boot start to this boot's election
      if (boot_begin) begin
        master_valid_reg <= 1'b0;
      end

      if (start) begin
        item_reg      <= {IDX_W{1'b0}};
        pass_reg      <= 1'b0;
        no_master_reg <= 1'b0;
        elections_reg <= 4'd0;
        deposed_reg   <= {NUM_CORES{1'b0}};
      end

      // the next master repeats the interrupted item with the same hosts, so a half-moved swap is redone
      if (master_lost) begin
        master_valid_reg <= 1'b0;
        deposed_reg      <= deposed_reg | onehot(master_reg);
        redo_reg         <= 1'b1;
      end else if (state_reg == S_ELECT) begin
        master_valid_reg <= elect_found;
        no_master_reg    <= !elect_found;
        if (elect_found) begin
          master_reg <= elect_pick;
          if (elections_reg != 4'hF) begin
            elections_reg <= elections_reg + 1'b1;
          end
        end
      end

      // the walk moves on after an item is finished or needs nothing
      if (((state_reg == S_SCAN) && !(item_work && !no_master_reg)) ||
          ((state_reg == S_FOREIGN) && !item_classes_ok) ||
          ((state_reg == S_CHOOSE) && (state_next != S_PROGRAM)) ||
          ((state_reg == S_COMMIT) && (kind_reg != K_SWAP)) || (state_reg == S_COMMIT_SWAP)) begin
        item_reg <= last_item ? {IDX_W{1'b0}} : item_reg + 1'b1;
        if (last_item) begin
          pass_reg <= 1'b1;
        end
      end

      // a foreign core whose classes fail gets its task moved in the second pass
      if ((state_reg == S_FOREIGN) || (state_reg == S_CHOOSE) || ((state_reg == S_SCAN) && no_master_reg)) begin
        redo_reg <= 1'b0;
      end

      if ((state_reg == S_FOREIGN) && item_classes_ok) begin
        kind_reg     <= K_FOREIGN;
        job_task_reg <= item_reg;
        job_core_reg <= item_core;
        second_reg   <= 1'b0;
      end

      if (state_reg == S_HOST) begin
        spare_reg       <= spare_mask;
        partner_reg     <= partner_mask;
        failed_core_reg <= item_core;
      end

      if ((state_reg == S_CHOOSE) && (state_next == S_PROGRAM)) begin
        job_task_reg <= item_reg;
        if (spare_reg != {NUM_CORES{1'b0}}) begin
          kind_reg     <= K_SPARE;
          job_core_reg <= spare_pick;
          second_reg   <= 1'b0;
        end else begin
          kind_reg       <= K_SWAP;
          job_core_reg   <= partner_pick;
          other_task_reg <= partner_task;
          second_reg     <= 1'b1;
        end
      end

      // the failed core takes the partner's task after the partner took this one
      if (state_reg == S_NEXT_JOB) begin
        second_reg <= 1'b0;
        if (second_reg) begin
          job_task_reg <= other_task_reg;
          job_core_reg <= failed_core_reg;
        end
      end

      if ((state_reg == S_REBIND) && (state_next == S_REBIND_WAIT)) begin
        engine_start_reg  <= 1'b1;
        engine_length_reg <= job_prog_len[10:0];
      end
    end
  end

  // watchdog on the master's progress
  always @(posedge clk) begin
    if (!rst_n) begin
      watchdog_reg <= {WORD_W{1'b0}};
      expired_reg  <= 1'b0;
    end else begin
      if (!watching || master_progress || master_lost) begin
        watchdog_reg <= {WORD_W{1'b0}};
      end else if (watchdog_reg != {WORD_W{1'b1}}) begin
        watchdog_reg <= watchdog_reg + 1'b1;
      end
      expired_reg <= watching && !master_progress && !master_lost && (watchdog_reg >= watchdog_limit);
    end
  end

  // results of each step
  always @(posedge clk) begin
    if (!rst_n) begin
      set_done_reg       <= {NUM_CORES{1'b0}};
      set_failed_reg     <= {NUM_CORES{1'b0}};
      revoke_reg         <= {NUM_CORES{1'b0}};
      assign_write_reg   <= 1'b0;
      assign_core_reg    <= {IDX_W{1'b0}};
      assign_task_reg    <= {IDX_W{1'b0}};
      drop_core_reg      <= {NUM_CORES{1'b0}};
      task_unassign_reg  <= {NUM_CORES{1'b0}};
      progress_write_reg <= 1'b0;
      progress_task_reg  <= {IDX_W{1'b0}};
      progress_value_reg <= `PG_PROGRESS_NONE;
      remap_write_reg    <= 1'b0;
      remap_task_reg     <= {IDX_W{1'b0}};
      remap_value_reg    <= {IDX_W{1'b0}};
    end else begin
      set_done_reg       <= {NUM_CORES{1'b0}};
      set_failed_reg     <= {NUM_CORES{1'b0}};
      revoke_reg         <= {NUM_CORES{1'b0}};
      assign_write_reg   <= 1'b0;
      drop_core_reg      <= {NUM_CORES{1'b0}};
      task_unassign_reg  <= {NUM_CORES{1'b0}};
      progress_write_reg <= 1'b0;
      remap_write_reg    <= 1'b0;

      if (master_lost) begin
        revoke_reg <= onehot(master_reg);
      end

      // without a master, or without a host, the task is left unassigned
      // a swap cut short leaves the partner's image torn, so its task goes too
      if ((state_reg == S_SCAN) && item_work && no_master_reg) begin
        task_unassign_reg <= onehot(item_reg);
        if (redo_reg && (kind_reg == K_SWAP)) begin
          task_unassign_reg <= onehot(item_reg) | onehot(other_task_reg);
          drop_core_reg     <= onehot(partner_pick);
        end
      end
      if ((state_reg == S_CHOOSE) && (state_next != S_PROGRAM) && !master_lost) begin
        task_unassign_reg <= onehot(item_reg);
        drop_core_reg     <= onehot(item_core);
      end

      if ((state_reg == S_FOREIGN) && !item_classes_ok && !master_lost) begin
        set_failed_reg <= onehot(item_core);
      end

      if (!master_lost) begin
        if ((state_reg == S_PROGRAM_WAIT) && master_xfer_done) begin
          progress_write_reg <= 1'b1;
          progress_task_reg  <= job_task_reg;
          progress_value_reg <= `PG_PROGRESS_PROGRAM;
        end
        if ((state_reg == S_DATA_WAIT) && master_xfer_done) begin
          progress_write_reg <= 1'b1;
          progress_task_reg  <= job_task_reg;
          progress_value_reg <= `PG_PROGRESS_DATA;
        end
        if ((state_reg == S_REBIND_WAIT) && master_engine_done) begin
          progress_write_reg <= 1'b1;
          progress_task_reg  <= job_task_reg;
          progress_value_reg <= `PG_PROGRESS_REBOUND;
        end
      end

      // remap entries only after every image of the item is loaded and rebound
      if (state_reg == S_COMMIT) begin
        if (kind_reg == K_FOREIGN) begin
          set_done_reg <= onehot(job_core_reg);
        end else begin
          remap_write_reg  <= 1'b1;
          remap_task_reg   <= item_reg;
          remap_value_reg  <= host_core;
          assign_write_reg <= 1'b1;
          assign_core_reg  <= host_core;
          assign_task_reg  <= item_reg;
          set_done_reg     <= onehot(host_core);
          if (kind_reg == K_SPARE) begin
            drop_core_reg <= onehot(failed_core_reg);
          end
        end
      end
      if (state_reg == S_COMMIT_SWAP) begin
        remap_write_reg  <= 1'b1;
        remap_task_reg   <= job_task_reg;
        remap_value_reg  <= failed_core_reg;
        assign_write_reg <= 1'b1;
        assign_core_reg  <= failed_core_reg;
        assign_task_reg  <= job_task_reg;
        set_done_reg     <= onehot(failed_core_reg);
      end
    end
  end

  assign unused_inputs = ^{task_table, job_prog_len[WORD_W-1:WORD_W-5], job_data_dst[WORD_W-1:16]};

  assign xfer_valid = (state_reg == S_PROGRAM) || (state_reg == S_DATA);
  assign xfer_source = (state_reg == S_DATA) ? job_data_addr : job_prog_addr;
  assign xfer_destination = (state_reg == S_DATA) ?
      (`PG_ADDR_DTCM_BASE | ({29'd0, job_core_reg} << `PG_WINDOW_SHIFT) | {16'd0, job_data_dst[15:0]}) :
      (`PG_ADDR_PTCM_BASE | ({29'd0, job_core_reg} << `PG_WINDOW_SHIFT));
  assign xfer_length = (state_reg == S_DATA) ? job_data_len : {job_prog_len[WORD_W-6:0], 5'd0};
  assign engine_start = engine_start_reg;
  assign engine_target = job_core_reg;
  assign engine_length = engine_length_reg;

  assign master = master_reg;
  assign master_valid = master_valid_reg;
  assign elections = elections_reg;
  assign electing = (state_reg == S_ELECT) || (state_reg == S_ABORT_WAIT);
  assign busy = (state_reg != S_IDLE);
  assign done = done_reg;

  assign set_done = set_done_reg;
  assign set_failed = set_failed_reg;
  assign revoke = revoke_reg;
  assign assign_write = assign_write_reg;
  assign assign_core = assign_core_reg;
  assign assign_task = assign_task_reg;
  assign drop_core = drop_core_reg;
  assign task_unassign = task_unassign_reg;
  assign progress_write = progress_write_reg;
  assign progress_task = progress_task_reg;
  assign progress_value = progress_value_reg;
  assign remap_write = remap_write_reg;
  assign remap_task = remap_task_reg;
  assign remap_value = remap_value_reg;

endmodule
