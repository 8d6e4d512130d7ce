`include "pg_defs.vh"

module coord_unit_tb #(
    parameter int NC = 4
);

  localparam int TimeLimit = 400000;
  localparam logic [31:0] ProgBase = 32'h4000_0000;
  localparam logic [31:0] DataBase = 32'h4100_0000;
  localparam logic [31:0] DataDst = 32'h0000_0100;
  localparam int RebindCore = (NC > 1) ? 1 : 0;

  typedef struct {
    int initiator;
    logic [31:0] source;
    logic [31:0] destination;
    logic [31:0] length;
    longint start;
    longint finish;
    bit error;
  } transfer_t;

  typedef struct {
    int initiator;
    int target;
    int length;
    longint start;
    longint finish;
  } rebind_t;

  typedef struct {
    int task_id;
    int core;
    longint at;
  } remap_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // register block and host side
  logic boot_request;
  logic [NC-1:0] core_start_request;
  logic [NC-1:0] core_halt_request;
  logic [NC*`PG_PC_W-1:0] core_entry_value;
  logic [3:0] num_tasks;
  logic [NC*256-1:0] task_words;
  logic [8*3-1:0] remap_core;
  logic [1:0] repair_cfg;
  logic [31:0] barrier_limit;
  logic [31:0] watchdog_limit;
  logic [NC*4-1:0] class_healthy;
  logic [NC-1:0] fmap_empty;
  logic [NC-1:0] key_done;
  logic [NC-1:0] repair_ctrl_selftest;
  logic [NC-1:0] repair_ctrl_rebind;
  logic [NC*11-1:0] rebind_length;
  logic [NC-1:0] debug_hold;

  // outputs
  logic num_tasks_write;
  logic [3:0] num_tasks_value;
  logic table_write;
  logic [3:0] table_write_beat;
  logic [`PG_BUS_DW-1:0] table_write_data;
  logic boot_busy;
  logic boot_done;
  logic boot_error;
  logic [NC-1:0] tasks_ended;
  logic [31:0] boot_cycles;
  logic [NC*`PG_STATE_W-1:0] core_state;
  logic [NC*4-1:0] task_state;
  logic [15:0] coord_status;
  logic event_boot_done;
  logic event_boot_error;
  logic event_tasks_ended;
  logic fetch_req_valid;
  logic [`PG_BUS_AW-1:0] fetch_req_addr;
  logic [`PG_BUS_LEN_W-1:0] fetch_req_len;
  logic [NC-1:0] core_start;
  logic [NC*`PG_PC_W-1:0] core_entry;
  logic [NC-1:0] core_halt_req;
  logic [NC*3-1:0] core_task_id;
  logic [NC-1:0] xfer_direct_valid;
  logic [NC-1:0] xfer_direct_ready;
  logic [NC*32-1:0] xfer_direct_source;
  logic [NC*32-1:0] xfer_direct_destination;
  logic [NC*32-1:0] xfer_direct_length;
  logic [NC-1:0] xfer_event_done;
  logic [NC-1:0] xfer_event_error;
  logic [NC-1:0] xfer_abort;
  logic [NC-1:0] xfer_aborted;
  logic [NC-1:0] selftest_start;
  logic [NC-1:0] guard_start;
  logic [NC-1:0] selftest_done;
  logic [NC-1:0] diag_done;
  logic [NC-1:0] guard_done;
  logic [NC-1:0] guard_port_pass;
  logic [NC-1:0] engine_start;
  logic [NC*3-1:0] engine_target;
  logic [NC*11-1:0] engine_length;
  logic [NC-1:0] engine_kat_start;
  logic [NC-1:0] engine_busy;
  logic [NC-1:0] engine_done;
  logic [NC-1:0] engine_error;
  logic [NC-1:0] engine_progress;
  logic [NC-1:0] engine_kat_done;
  logic [NC-1:0] engine_kat_pass;
  logic [NC-1:0] repair_progress;
  logic [NC*4-1:0] defect_flags;
  logic [NC*4-1:0] repair_status;
  logic [NC-1:0] host_run;
  logic remap_write;
  logic [2:0] remap_task;
  logic [2:0] remap_value;
  logic [NC-1:0] entry_write;
  logic [NC*`PG_PC_W-1:0] entry_value;
  logic boot_running;
  logic [NC-1:0] rights_local;
  logic [NC-1:0] rights_own_ptcm;
  logic [NC-1:0] rights_master;
  logic [NC-1:0] rights_host;

  // core halted and running
  logic [NC-1:0] core_running;
  logic [NC-1:0] core_halted;

  // behaviour knobs of the responders
  int selftest_cycles[NC];
  bit selftest_hang[NC];
  bit diag_ok[NC];
  bit kat_ok[NC];
  bit port_ok[NC];
  bit engine_stall[NC];
  bit engine_fail[NC];
  logic [31:0] error_source;
  bit error_once;
  bit error_armed;
  int stall_xfer_core;
  logic [31:0] stall_source;
  bit stall_armed;
  int abort_drain;

  transfer_t transfers[$];
  rebind_t rebinds[$];
  remap_t remaps[$];
  int entry_seen[NC];
  longint start_seen[NC];
  int start_count[NC];
  int host_taken[NC];
  int selftest_count[NC];
  int kat_count[NC];
  int guard_count[NC];
  longint guard_pass_at[NC];
  bit saw_progress_rebound[NC];
  bit master_was_valid;
  longint abort_at[NC];
  longint aborted_at[NC];
  int abort_count[NC];
  longint election_at[$];

  pg_coord #(
      .NUM_CORES(NC),
      .NUM_UNITS(6),
      .UNIT_OPS ({NC * 6{3'b111}})
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .boot_auto              (1'b0),
      .boot_request           (boot_request),
      .fetch_request          (1'b0),
      .core_start_request     (core_start_request),
      .core_halt_request      (core_halt_request),
      .core_entry_value       (core_entry_value),
      .boot_table             (32'h0),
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
      .fetch_req_ready        (1'b0),
      .fetch_req_addr         (fetch_req_addr),
      .fetch_req_len          (fetch_req_len),
      .fetch_rsp_valid        (1'b0),
      .fetch_rsp_rdata        ('0),
      .fetch_rsp_err          (2'b00),
      .fetch_rsp_last         (1'b0),
      .dtcm_ready             ({NC{1'b1}}),
      .core_running           (core_running),
      .core_halted            (core_halted),
      .core_exception         ({NC{1'b0}}),
      .core_cause             ('0),
      .core_start             (core_start),
      .core_entry             (core_entry),
      .core_halt_req          (core_halt_req),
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%0d: %s", cycle, message);
    end
  endtask

  // behavioural cores, self-test units and guards
  for (genvar k = 0; k < NC; k++) begin : g_core
    int run_left;
    int selftest_left;
    int kat_left;
    int guard_left;
    int engine_left;
    int xfer_left;
    int abort_left;
    int engine_job;
    int xfer_job;
    bit diag_late;

    always @(posedge clk) begin
      selftest_done[k]    <= 1'b0;
      engine_kat_done[k]  <= 1'b0;
      guard_done[k]       <= 1'b0;
      key_done[k]         <= 1'b0;
      engine_done[k]      <= 1'b0;
      engine_progress[k]  <= 1'b0;
      xfer_event_done[k]  <= 1'b0;
      xfer_event_error[k] <= 1'b0;
      xfer_aborted[k]     <= 1'b0;
      repair_progress[k]  <= 1'b0;
      if (!rst_n) begin
        core_running[k] <= 1'b0;
        core_halted[k] <= 1'b1;
        run_left <= 0;
        selftest_left <= 0;
        kat_left <= 0;
        guard_left <= 0;
        engine_left <= 0;
        xfer_left <= 0;
        abort_left <= 0;
        diag_done[k] <= 1'b0;
        engine_kat_pass[k] <= 1'b0;
        guard_port_pass[k] <= 1'b0;
        diag_late <= 1'b0;
        engine_busy[k] <= 1'b0;
        engine_error[k] <= 1'b0;
      end else begin
        // core runs its task for a while and halts
        if (core_start[k]) begin
          core_running[k] <= 1'b1;
          core_halted[k] <= 1'b0;
          run_left <= 60;
          start_seen[k] <= cycle;
          start_count[k] <= start_count[k] + 1;
          entry_seen[k] <= int'(core_entry[`PG_PC_W*k+:`PG_PC_W]);
        end else if (core_running[k] && (run_left == 1 || core_halt_req[k])) begin
          core_running[k] <= 1'b0;
          core_halted[k] <= 1'b1;
          run_left <= 0;
        end else if (run_left > 0) begin
          run_left <= run_left - 1;
        end

        if (selftest_start[k]) begin
          selftest_count[k]++;
          diag_done[k]  <= 1'b0;
          selftest_left <= selftest_hang[k] ? -1 : selftest_cycles[k];
        end else if (selftest_left == 1) begin
          // the result level follows the done pulse by a cycle, as the self-test unit's does
          selftest_done[k] <= 1'b1;
          diag_late <= 1'b1;
          selftest_left <= 0;
        end else if (selftest_left > 1) begin
          selftest_left <= selftest_left - 1;
        end
        if (diag_late) begin
          diag_done[k] <= diag_ok[k];
          diag_late <= 1'b0;
        end

        if (engine_kat_start[k]) begin
          kat_count[k]++;
          kat_left <= 7;
        end else if (kat_left == 1) begin
          engine_kat_done[k] <= 1'b1;
          engine_kat_pass[k] <= kat_ok[k];
          kat_left <= 0;
        end else if (kat_left > 1) begin
          kat_left <= kat_left - 1;
        end

        if (guard_start[k]) begin
          guard_count[k]++;
          guard_port_pass[k] <= 1'b0;
          guard_left <= 12;
        end else if (guard_left > 0) begin
          if (guard_left == 4 && port_ok[k]) key_done[k] <= 1'b1;
          if (guard_left == 2) guard_done[k] <= 1'b1;
          if (guard_left == 1) guard_port_pass[k] <= port_ok[k];
          guard_left <= guard_left - 1;
        end

        // engine runs one bundle per two cycles
        if (engine_start[k]) begin
          rebind_t job;
          job.initiator = k;
          job.target = int'(engine_target[3*k+:3]);
          job.length = int'(engine_length[11*k+:11]);
          job.start = cycle;
          job.finish = -1;
          rebinds.push_back(job);
          engine_job <= rebinds.size() - 1;
          engine_busy[k] <= 1'b1;
          engine_error[k] <= 1'b0;
          engine_left <= engine_stall[k] ? -1 : 2 * job.length + 4;
        end else if (engine_left == 1) begin
          engine_busy[k] <= 1'b0;
          engine_left <= 0;
          if (engine_fail[k]) begin
            engine_error[k] <= 1'b1;
            engine_fail[k] = 1'b0;
          end
          engine_done[k] <= 1'b1;
          rebinds[engine_job].finish = cycle;
        end else if (engine_left > 1) begin
          engine_left <= engine_left - 1;
          engine_progress[k] <= engine_left[0];
        end

        // transfer controller, a beat of progress every cycle. An abort of a running move
        // drains for abort_drain cycles, one of an idle controller is answered at once.
        if (xfer_abort[k]) begin
          abort_count[k]++;
          if (abort_at[k] < 0) abort_at[k] = cycle;
          if (xfer_left != 0) begin
            xfer_left  <= 0;
            abort_left <= abort_drain;
            transfers[xfer_job].error = 1'b1;
          end else begin
            xfer_aborted[k] <= 1'b1;
            aborted_at[k] = cycle;
          end
        end else if (abort_left == 1) begin
          abort_left <= 0;
          xfer_aborted[k] <= 1'b1;
          aborted_at[k] = cycle;
        end else if (abort_left > 1) begin
          abort_left <= abort_left - 1;
        end else if (xfer_direct_valid[k] && xfer_direct_ready[k]) begin
          transfer_t move;
          move.initiator = k;
          move.source = xfer_direct_source[32*k+:32];
          move.destination = xfer_direct_destination[32*k+:32];
          move.length = xfer_direct_length[32*k+:32];
          move.start = cycle;
          move.finish = -1;
          move.error = 1'b0;
          transfers.push_back(move);
          xfer_job  <= transfers.size() - 1;
          xfer_left <= (stall_xfer_core == k) ? -1 : int'(move.length >> 4) + 3;
          if (stall_armed && move.source == stall_source) begin
            xfer_left <= -1;
            stall_armed = 1'b0;
          end
        end else if (xfer_left == 1) begin
          xfer_left <= 0;
          transfers[xfer_job].finish = cycle;
          if (error_armed && transfers[xfer_job].source == error_source) begin
            xfer_event_error[k] <= 1'b1;
            transfers[xfer_job].error = 1'b1;
            if (error_once) error_armed = 1'b0;
          end else begin
            xfer_event_done[k] <= 1'b1;
          end
        end else if (xfer_left > 1) begin
          xfer_left <= xfer_left - 1;
          repair_progress[k] <= 1'b1;
        end
      end
    end

    assign xfer_direct_ready[k] = rst_n && (xfer_left == 0) && (abort_left == 0) && !xfer_abort[k] &&
        !xfer_event_done[k] && !xfer_event_error[k] && !xfer_aborted[k];

    always @(posedge clk) begin
      if (rst_n && guard_port_pass[k] && engine_kat_pass[k] && guard_pass_at[k] < 0)
        guard_pass_at[k] <= cycle;
      if (rst_n && task_state[4*k+:3] == 3'd3) saw_progress_rebound[k] <= 1'b1;
    end
  end

  // Host runs by the rules of REPAIR_CTRL, from the core model's own levels: a write is taken
  // outside boot on a halted core that does not run, with no run of the core, no start in flight
  // and no debug hold. The run lasts until REPAIR_STATUS.BUSY falls after the responder's done.
  for (genvar k = 0; k < NC; k++) begin : g_host
    bit run_active;
    bit run_selftest;
    bit done_seen;
    int done_age;
    bit taken_before;
    bit refused_before;
    logic [3:0] status_before;

    always @(posedge clk) begin
      if (!rst_n) begin
        run_active <= 1'b0;
        run_selftest <= 1'b0;
        done_seen <= 1'b0;
        done_age <= 0;
        taken_before <= 1'b0;
        refused_before <= 1'b0;
      end else begin
        bit write;
        bit selftest;
        bit run_over;
        bit taken;
        bit busy;
        write = repair_ctrl_selftest[k] || repair_ctrl_rebind[k];
        selftest = repair_ctrl_selftest[k];
        busy = repair_status[4*k];
        run_over = run_active && done_seen && !busy;
        taken = write && !boot_busy && (!run_active || run_over) && core_halted[k] && !core_running[k] &&
            !core_start[k] && !debug_hold[k];

        check(host_run[k] === (taken || (run_active && !run_over)), $sformatf(
              "core %0d host_run %b, expected %b (write %b, run %b, BUSY %b)",
              k,
              host_run[k],
              taken || (run_active && !run_over),
              write,
              run_active,
              busy
              ));

        // the cycle after a write
        if (taken_before) begin
          if (run_selftest)
            check(selftest_start[k], $sformatf("core %0d: taken SELFTEST without a self-test start", k));
          else
            check(engine_start[k] && engine_target[3*k+:3] == 3'(k) &&
                  engine_length[11*k+:11] == rebind_length[11*k+:11], $sformatf(
                  "core %0d: taken REBIND without an engine start on the core, REBIND_LEN long", k));
          check(repair_status[4*k+:4] == 4'b0001, $sformatf(
                "core %0d REPAIR_STATUS 0x%h after a taken write, expected BUSY", k, repair_status[4*k+:4]));
        end
        if (refused_before) begin
          check(!selftest_start[k] && !(engine_start[k] && engine_target[3*k+:3] == 3'(k)), $sformatf(
                "core %0d: a refused REPAIR_CTRL write started a run", k));
          check(repair_status[4*k+:4] == status_before, $sformatf(
                "core %0d REPAIR_STATUS 0x%h after a refused write, was 0x%h",
                k,
                repair_status[4*k+:4],
                status_before
                ));
        end

        // CTRL.START is ignored in the write's cycle and through the run
        if (run_active && !run_over)
          check(!core_start[k], $sformatf("core %0d started beside its host run", k));

        if (run_active && !run_over && !done_seen)
          check(busy, $sformatf("core %0d REPAIR_STATUS.BUSY fell before the run ended", k));
        if (done_seen && busy && done_age > 4) begin
          check(1'b0, $sformatf("core %0d REPAIR_STATUS.BUSY still set %0d cycles after the run ended", k,
                                done_age));
          done_age <= 0;
        end else if (done_seen) begin
          done_age <= done_age + 1;
        end

        taken_before <= taken;
        refused_before <= write && !taken && !boot_busy && (!run_active || run_over);
        status_before <= repair_status[4*k+:4];
        if (taken) begin
          host_taken[k] <= host_taken[k] + 1;
          run_active <= 1'b1;
          run_selftest <= selftest;
          done_seen <= 1'b0;
          done_age <= 0;
        end else if (run_over) begin
          run_active <= 1'b0;
          done_seen <= 1'b0;
        end else if (run_active && (run_selftest ? selftest_done[k] : engine_done[k])) begin
          done_seen <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !master_was_valid && coord_status[3]) begin
      $display("%0d: master %0d elected", cycle, coord_status[2:0]);
      election_at.push_back(cycle);
    end
    if (rst_n && master_was_valid && !coord_status[3])
      $display("%0d: master %0d lost its role", cycle, coord_status[2:0]);
    master_was_valid <= rst_n && coord_status[3];
    if (rst_n && remap_write) begin
      remap_t entry;
      entry.task_id = int'(remap_task);
      entry.core = int'(remap_value);
      entry.at = cycle;
      remaps.push_back(entry);
    end
  end

  // scenario set-up
  function automatic void task_entry(int task_id, logic [3:0] required, int prog_len);
    task_words[256*task_id+32*0+:32] = ProgBase + 32'h1_0000 * task_id;
    task_words[256*task_id+32*1+:32] = prog_len;
    task_words[256*task_id+32*2+:32] = DataBase + 32'h1000 * task_id;
    task_words[256*task_id+32*3+:32] = 32'd64;
    task_words[256*task_id+32*4+:32] = DataDst;
    task_words[256*task_id+32*5+:32] = 32'd2 + task_id;
    task_words[256*task_id+32*6+:32] = {28'd0, required};
    task_words[256*task_id+32*7+:32] = 32'd0;
  endfunction

  task automatic reset_scenario(int tasks);
    rst_n = 1'b0;
    boot_request = 1'b0;
    core_start_request = '0;
    core_halt_request = '0;
    core_entry_value = '0;
    num_tasks = 4'(tasks);
    task_words = '0;
    remap_core = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
    repair_cfg = 2'b11;
    barrier_limit = 32'h0002_0000;
    watchdog_limit = 32'h0000_4000;
    class_healthy = {NC{4'hF}};
    fmap_empty = '1;
    repair_ctrl_selftest = '0;
    repair_ctrl_rebind = '0;
    rebind_length = '0;
    debug_hold = '0;
    error_source = '0;
    error_once = 1'b0;
    error_armed = 1'b0;
    stall_xfer_core = -1;
    stall_source = '0;
    stall_armed = 1'b0;
    abort_drain = 30;
    election_at.delete();
    transfers.delete();
    rebinds.delete();
    remaps.delete();
    for (int k = 0; k < NC; k++) begin
      selftest_cycles[k] = 200 + 13 * k;
      selftest_hang[k] = 1'b0;
      diag_ok[k] = 1'b1;
      kat_ok[k] = 1'b1;
      port_ok[k] = 1'b1;
      engine_stall[k] = 1'b0;
      engine_fail[k] = 1'b0;
      entry_seen[k] = -1;
      start_seen[k] = -1;
      start_count[k] = 0;
      host_taken[k] = 0;
      selftest_count[k] = 0;
      kat_count[k] = 0;
      guard_count[k] = 0;
      guard_pass_at[k] = -1;
      saw_progress_rebound[k] = 1'b0;
      abort_at[k] = -1;
      aborted_at[k] = -1;
      abort_count[k] = 0;
    end
    for (int t = 0; t < tasks; t++) task_entry(t, 4'b1001, 16 + t);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic boot(output bit finished);
    longint limit;
    @(posedge clk);
    boot_request <= 1'b1;
    @(posedge clk);
    boot_request <= 1'b0;
    limit = cycle + TimeLimit;
    finished = 1'b0;
    while (cycle < limit) begin
      @(posedge clk);
      if (boot_done && !boot_busy) begin
        finished = 1'b1;
        break;
      end
    end
    check(finished, "boot did not end within the cycle limit");
    repeat (4) @(posedge clk);
  endtask

  function automatic int state_of(int k);
    return int'(core_state[4*k+:4]);
  endfunction

  function automatic int progress_of(int t);
    return int'(task_state[4*t+:3]);
  endfunction

  function automatic bit unassigned(int t);
    return task_state[4*t+3];
  endfunction

  function automatic logic [31:0] ptcm(int k);
    return `PG_ADDR_PTCM_BASE | (k << 20);
  endfunction

  function automatic logic [31:0] dtcm(int k);
    return `PG_ADDR_DTCM_BASE | (k << 20) | DataDst;
  endfunction

  // index of the successful move of task t's program into core k by initiator i, or -1
  function automatic int find_move(int initiator, int task_id, int k, bit is_program);
    for (int i = 0; i < transfers.size(); i++) begin
      if (transfers[i].initiator == initiator && !transfers[i].error && transfers[i].finish >= 0 &&
          transfers[i].source == (is_program ? ProgBase + 32'h1_0000 * task_id : DataBase + 32'h1000 * task_id) &&
          transfers[i].destination == (is_program ? ptcm(
              k
          ) : dtcm(
              k
          )))
        return i;
    end
    return -1;
  endfunction

  function automatic int find_rebind(int initiator, int k);
    for (int i = 0; i < rebinds.size(); i++)
    if (rebinds[i].initiator == initiator && rebinds[i].target == k && rebinds[i].finish >= 0)
      return i;
    return -1;
  endfunction

  function automatic int find_remap(int task_id);
    for (int i = 0; i < remaps.size(); i++) if (remaps[i].task_id == task_id) return i;
    return -1;
  endfunction

  task automatic expect_running(int k, int task_id);
    check(state_of(k) inside {`PG_ST_RUNNING, `PG_ST_HALTED}, $sformatf(
          "core %0d state %0d, expected running or halted", k, state_of(k)));
    check(entry_seen[k] == 2 + task_id, $sformatf(
          "core %0d started at %0d, expected entry %0d of task %0d",
          k,
          entry_seen[k],
          2 + task_id,
          task_id
          ));
    check(progress_of(task_id) == 4 && !unassigned(task_id), $sformatf(
          "TASK_STATE_%0d progress %0d unassigned %0d, expected released",
          task_id,
          progress_of(
              task_id
          ),
          unassigned(
              task_id
          )
          ));
  endtask

  task automatic expect_coord(bit valid, int master, int elections, int spares);
    check(coord_status[3] == valid, $sformatf(
          "COORD.MASTER_VALID %0d, expected %0d", coord_status[3], valid));
    if (valid)
      check(coord_status[2:0] == master, $sformatf(
            "COORD.MASTER %0d, expected %0d", coord_status[2:0], master));
    check(coord_status[15:12] == elections, $sformatf(
          "COORD.ELECTIONS %0d, expected %0d", coord_status[15:12], elections));
    check(coord_status[11:8] == spares, $sformatf(
          "COORD.SPARES %0d, expected %0d", coord_status[11:8], spares));
    check(coord_status[6:4] == `PG_PHASE_RELEASED, $sformatf(
          "COORD.PHASE %0d, expected released", coord_status[6:4]));
  endtask

  // every core loads its own task and no master is needed
  task automatic scenario_healthy();
    bit ok;
    $display("scenario: fault-free boot, one task per core");
    reset_scenario(NC);
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    for (int k = 0; k < NC; k++) begin
      expect_running(k, k);
      check(selftest_count[k] == 1 && kat_count[k] == 1 && guard_count[k] == 1, $sformatf(
            "core %0d: self-test %0d, check %0d, guard %0d runs, expected one each",
            k,
            selftest_count[k],
            kat_count[k],
            guard_count[k]
            ));
      check(find_move(k, k, k, 1) >= 0 && find_move(k, k, k, 0) >= 0, $sformatf(
            "core %0d did not load its own images", k));
      check(transfers[find_move(k, k, k, 1)].start > guard_pass_at[k], $sformatf(
            "core %0d loaded before its guard passed", k));
      check(defect_flags[4*k+:4] == 4'hF, $sformatf(
            "core %0d DEFECT flags 0x%h, expected 0xF", k, defect_flags[4*k+:4]));
    end
    check(rebinds.size() == 0, "the engine ran with an empty fault map");
    check(remaps.size() == 0, "REMAP written without task rebinding");
    expect_coord(0, 0, 0, 0);
  endtask

  // SELFTEST clear keeps the map and sets DIAG_DONE at once, REBIND runs the own engine
  task automatic scenario_rebind_no_selftest();
    bit ok;
    int index;
    $display("scenario: REPAIR_CFG.SELFTEST clear, core 1 rebinds its program");
    reset_scenario(NC);
    repair_cfg = 2'b10;
    fmap_empty[RebindCore] = 1'b0;
    boot(ok);
    if (!ok) return;
    for (int k = 0; k < NC; k++) begin
      check(selftest_count[k] == 0, $sformatf("core %0d ran self-test with SELFTEST clear", k));
      check(defect_flags[4*k] == 1'b1, $sformatf("core %0d DIAG_DONE clear", k));
      expect_running(k, k);
    end
    index = find_rebind(RebindCore, RebindCore);
    check(index >= 0 && rebinds.size() == 1, "the core did not rebind its own program once");
    if (index >= 0) begin
      check(rebinds[index].length == 16 + RebindCore, $sformatf(
            "rebind length %0d, expected PROG_LEN %0d", rebinds[index].length, 16 + RebindCore));
      check(rebinds[index].start > transfers[find_move(RebindCore, RebindCore, RebindCore, 0
            )].finish, "rebind started before the data load ended");
    end
    check(saw_progress_rebound[RebindCore], "TASK_STATE never showed the rebound step");
    expect_coord(0, 0, 0, 0);
  endtask

  // the only multiplier of core 0 is faulty: its task moves to the spare core (DR-8)
  task automatic scenario_spare(bit master_error);
    bit ok;
    int program_move;
    int rebind;
    int remap;
    $display("scenario: missing MAC on core 0, task rebinding to the spare%s",
             master_error ? ", first master's transfer fails" : "");
    reset_scenario(NC - 1);
    task_entry(0, 4'b1101, 20);
    class_healthy[3:0] = 4'b1011;
    fmap_empty[NC-1]   = 1'b0;
    if (master_error) begin
      error_source = ProgBase;
      error_once   = 1'b1;
      error_armed  = 1'b1;
    end
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    check(state_of(0) == `PG_ST_REPAIR_FAILED, $sformatf(
          "core 0 state %0d, expected self-repair failed", state_of(0)));
    check(start_seen[0] < 0, "core 0 was started");
    for (int k = 1; k < NC - 1; k++) expect_running(k, k);
    expect_running(NC - 1, 0);
    program_move = find_move(master_error ? 2 : 1, 0, NC - 1, 1);
    rebind = find_rebind(master_error ? 2 : 1, NC - 1);
    remap = find_remap(0);
    check(program_move >= 0, "the master did not load task 0 into the spare");
    check(rebind >= 0, "the master did not rebind task 0 for the spare");
    check(remap >= 0 && remaps.size() == 1 && remaps[remap].core == NC - 1,
          "REMAP_0 not written once with the spare core");
    if (program_move >= 0 && rebind >= 0 && remap >= 0)
      check(
          remaps[remap].at > rebinds[rebind].finish && rebinds[rebind].start > transfers[program_move].finish,
          "REMAP_0 written before the reload and rebind ended");
    expect_coord(1, master_error ? 2 : 1, master_error ? 2 : 1, 1);
  endtask

  // no spare: core 0 swaps tasks with core 1
  task automatic scenario_swap();
    bit ok;
    int first;
    int second;
    $display("scenario: missing MAC on core 0, swap with core 1");
    reset_scenario(NC);
    task_entry(0, 4'b1101, 20);
    class_healthy[3:0] = 4'b1011;
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    expect_running(1, 0);
    expect_running(0, 1);
    for (int k = 2; k < NC; k++) expect_running(k, k);
    check(find_move(1, 0, 1, 1) >= 0 && find_move(1, 1, 0, 1) >= 0,
          "the master did not reload both tasks");
    first  = find_remap(0);
    second = find_remap(1);
    check(first >= 0 && second >= 0 && remaps[first].core == 1 && remaps[second].core == 0,
          "REMAP_0 and REMAP_1 not swapped");
    if (first >= 0 && find_move(1, 1, 0, 0) >= 0)
      check(remaps[first].at > transfers[find_move(1, 1, 0, 0)].finish,
            "REMAP written before both reloads ended");
    expect_coord(1, 1, 1, 0);
  endtask

  // the master's engine fails on the second move of a swap: the next master redoes both moves (DR-9)
  task automatic scenario_swap_redo(bit exhaust);
    bit ok;
    int first;
    int second;
    $display("scenario: swap cut short by %s",
             exhaust ? "every master's engine failing" : "a failing engine");
    reset_scenario(NC);
    task_entry(0, 4'b1101, 20);
    class_healthy[3:0] = 4'b1011;
    fmap_empty[0] = 1'b0;
    engine_fail[1] = 1'b1;
    if (exhaust) for (int k = 0; k < NC; k++) engine_fail[k] = 1'b1;
    boot(ok);
    if (!ok) return;
    for (int k = 2; k < NC; k++) expect_running(k, k);
    if (exhaust) begin
      check(boot_error && unassigned(0) && unassigned(1), "tasks 0 and 1 not both unassigned");
      check(start_seen[0] < 0 && start_seen[1] < 0, "a core with a torn image was started");
      check(remaps.size() == 0, "REMAP written without a finished swap");
      expect_coord(0, 0, NC, 2);
      return;
    end
    check(!boot_error, "STATUS.ERROR set");
    expect_running(1, 0);
    expect_running(0, 1);
    check(find_move(2, 0, 1, 1) >= 0 && find_move(2, 1, 0, 1) >= 0,
          "master 2 did not redo both moves");
    check(find_rebind(2, 0) >= 0, "master 2 did not rebind the image moved to core 0");
    first  = find_remap(0);
    second = find_remap(1);
    check(
        remaps.size() == 2 && first >= 0 && second >= 0 && remaps[first].core == 1 && remaps[second].core == 0,
        "REMAP_0 and REMAP_1 not written once each with the swap");
    if (first >= 0 && find_rebind(2, 0) >= 0)
      check(remaps[first].at > rebinds[find_rebind(2, 0)].finish,
            "REMAP written before the last rebind ended");
    expect_coord(1, 2, 2, 0);
  endtask

  // a guard-declined core is loaded and rebound by the master (DR-10)
  task automatic scenario_foreign();
    bit ok;
    int rebind;
    $display("scenario: known-answer check of core 2 fails, foreign repair");
    reset_scenario(NC);
    kat_ok[2] = 1'b0;
    fmap_empty[2] = 1'b0;
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    for (int k = 0; k < NC; k++) expect_running(k, k);
    check(defect_flags[11:8] == 4'b0101, $sformatf(
          "core 2 DEFECT flags 0x%h, expected DIAG_DONE and PORT_PASS", defect_flags[11:8]));
    check(find_move(2, 2, 2, 1) < 0, "core 2 loaded its own task after its guard declined");
    check(find_move(0, 2, 2, 1) >= 0 && find_move(0, 2, 2, 0) >= 0,
          "master 0 did not load core 2's images");
    rebind = find_rebind(0, 2);
    check(rebind >= 0, "master 0 did not rebind core 2's program with the engine");
    check(remaps.size() == 0, "REMAP written for foreign repair");
    expect_coord(1, 0, 1, 0);
  endtask

  // a master whose engine stalls is replaced after WATCHDOG_LIMIT (DR-9)
  task automatic scenario_watchdog();
    bit ok;
    $display("scenario: stalled engine of the master, watchdog and re-election");
    reset_scenario(NC - 1);
    task_entry(0, 4'b1101, 20);
    class_healthy[3:0] = 4'b1011;
    fmap_empty[NC-1] = 1'b0;
    engine_stall[1] = 1'b1;
    watchdog_limit = 32'd300;
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    expect_running(NC - 1, 0);
    check(find_rebind(2, NC - 1) >= 0, "the second master did not rebind task 0");
    check(find_move(2, 0, NC - 1, 1) >= 0,
          "the second master did not reload the program from the external image");
    check(remaps.size() == 1, $sformatf("%0d REMAP writes, expected one", remaps.size()));
    expect_coord(1, 2, 2, 1);
  endtask

  // a failed local load is rebound to the spare (axi_err with an error that answers once)
  task automatic scenario_load_error();
    bit ok;
    $display("scenario: local program load of core 0 fails once");
    reset_scenario(NC - 1);
    error_source = ProgBase;
    error_once   = 1'b1;
    error_armed  = 1'b1;
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    check(state_of(0) == `PG_ST_REPAIR_FAILED, "core 0 not self-repair failed");
    expect_running(NC - 1, 0);
    check(find_remap(0) >= 0 && remaps[find_remap(0)].core == NC - 1, "REMAP_0 not the spare core");
    check(rebinds.size() == 0, "the engine ran with empty fault maps");
  endtask

  // self-test that never ends and a diagnosis without DIAG_DONE (R2-3)
  task automatic scenario_barrier();
    bit ok;
    $display("scenario: core 3 self-test hangs, core 1 ends without DIAG_DONE");
    reset_scenario(NC - 1);
    selftest_hang[NC-1] = 1'b1;
    diag_ok[1] = 1'b0;
    barrier_limit = 32'd3000;
    boot(ok);
    if (!ok) return;
    check(boot_cycles >= 3000, $sformatf(
          "BOOT_CYCLES %0d, barrier ended before BARRIER_LIMIT", boot_cycles));
    check(state_of(NC - 1) == `PG_ST_REPAIR_FAILED,
          "the core that never reported is not self-repair failed");
    check(state_of(1) == `PG_ST_REPAIR_FAILED,
          "the core without DIAG_DONE is not self-repair failed");
    check(start_seen[1] < 0 && start_seen[NC-1] < 0, "a failed core was started");
    check(guard_count[1] == 0, "the guard ran without DIAG_DONE");
    check(unassigned(1), "task 1 has no host but is not unassigned");
    check(boot_error, "STATUS.ERROR clear with an unassigned task");
    check(find_remap(1) < 0, "task 1 remapped onto a core without DIAG_DONE");
    for (int k = 0; k < NC - 1; k++) if (k != 1) expect_running(k, k);

    // the core without diagnosis ignores START until a host self-test completes it
    core_entry_value[`PG_PC_W+:`PG_PC_W] <= 10'd7;
    core_start_request[1] <= 1'b1;
    @(posedge clk);
    core_start_request[1] <= 1'b0;
    repeat (4) @(posedge clk);
    check(start_seen[1] < 0, "core 1 without DIAG_DONE started by the host");
    diag_ok[1] = 1'b1;
    repair_ctrl_selftest[1] <= 1'b1;
    @(posedge clk);
    repair_ctrl_selftest[1] <= 1'b0;
    repeat (400) @(posedge clk);
    check(defect_flags[4] == 1'b1, "host self-test did not set DIAG_DONE of core 1");
    core_start_request[1] <= 1'b1;
    @(posedge clk);
    core_start_request[1] <= 1'b0;
    repeat (4) @(posedge clk);
    check(start_seen[1] >= 0 && entry_seen[1] == 7,
          "core 1 not started at ENTRY after its self-test");
  endtask

  // one abort, of controller k alone, answered after the stand-in's drain
  task automatic expect_one_abort(int k);
    check(abort_count[k] == 1, $sformatf(
          "controller %0d aborted %0d times, expected once", k, abort_count[k]));
    for (int other = 0; other < NC; other++)
      if (other != k)
        check(abort_count[other] == 0, $sformatf("controller %0d aborted as well", other));
    check(aborted_at[k] == abort_at[k] + abort_drain, $sformatf(
          "abort of controller %0d sent at %0d, answered at %0d", k, abort_at[k], aborted_at[k]));
  endtask

  // a program load that never ends: the barrier stops its core and aborts the transfer, and the
  // global phase waits for the abort to complete
  task automatic scenario_barrier_abort();
    bit ok;
    int stopped;
    int first_global;
    stopped = NC - 2;
    $display("scenario: core %0d's program load hangs until the barrier aborts it", stopped);
    reset_scenario(NC - 1);
    stall_source  = ProgBase + 32'h1_0000 * stopped;
    stall_armed   = 1'b1;
    abort_drain   = 40;
    barrier_limit = 32'd3000;
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    check(state_of(stopped) == `PG_ST_REPAIR_FAILED, $sformatf(
          "core %0d state %0d, expected self-repair failed", stopped, state_of(stopped)));
    expect_one_abort(stopped);
    check(abort_at[stopped] >= 3000, $sformatf(
          "core %0d aborted at %0d, before the barrier", stopped, abort_at[stopped]));
    first_global = -1;
    for (int i = 0; i < transfers.size() && first_global < 0; i++)
      if (transfers[i].start > abort_at[stopped]) first_global = i;
    check(first_global >= 0, "no transfer of the global phase");
    check(election_at.size() == 1 && election_at[0] > aborted_at[stopped],
          "master elected before the aborted transfer controller answered");
    if (first_global >= 0)
      check(transfers[first_global].start > aborted_at[stopped],
            "the global phase loaded a core before the abort completed");
    check(start_seen[stopped] < 0, "the stopped core was started");
    for (int k = 0; k < NC - 1; k++) if (k != stopped) expect_running(k, k);
    expect_running(NC - 1, stopped);
    expect_coord(1, 0, 1, 1);
  endtask

  // the master's transfer stalls in the global phase: the watchdog revokes it, its transfer is
  // aborted and the next election waits for the abort
  task automatic scenario_revoke_abort();
    bit ok;
    $display("scenario: master's program load stalls, watchdog, abort and re-election");
    reset_scenario(NC - 1);
    task_entry(0, 4'b1101, 20);
    class_healthy[3:0] = 4'b1011;
    stall_source = ProgBase;
    stall_armed = 1'b1;
    abort_drain = 25;
    watchdog_limit = 32'd300;
    boot(ok);
    if (!ok) return;
    check(!boot_error, "STATUS.ERROR set");
    expect_one_abort(1);
    check(election_at.size() == 2 && election_at[1] > aborted_at[1],
          "second master elected before the revoked master's abort completed");
    check(find_move(2, 0, NC - 1, 1) >= 0,
          "the second master did not reload task 0 into the spare");
    if (find_move(2, 0, NC - 1, 1) >= 0)
      check(transfers[find_move(2, 0, NC-1, 1)].start > aborted_at[1],
            "the second master loaded before the abort completed");
    expect_running(NC - 1, 0);
    expect_coord(1, 2, 2, 1);
  endtask

  // every guard declines: no candidate, tasks unassigned, boot ends (R2-6)
  task automatic scenario_no_candidate();
    bit ok;
    $display("scenario: every guard declines");
    reset_scenario(2);
    for (int k = 0; k < NC; k++) port_ok[k] = 1'b0;
    boot(ok);
    if (!ok) return;
    check(boot_error, "STATUS.ERROR clear");
    check(unassigned(0) && unassigned(1), "tasks 0 and 1 not unassigned");
    for (int k = 0; k < NC; k++) check(start_seen[k] < 0, $sformatf("core %0d started", k));
    check(transfers.size() == 0, "a transfer ran without a passed guard");
    expect_coord(0, 0, 0, NC);
  endtask

  // host self-test and rebind outside boot
  task automatic scenario_host();
    bit ok;
    $display("scenario: REPAIR_CTRL self-test and rebind");
    reset_scenario(0);
    @(posedge clk);
    repair_ctrl_selftest[2] <= 1'b1;
    @(posedge clk);
    repair_ctrl_selftest[2] <= 1'b0;
    repeat (2) @(posedge clk);
    check(repair_status[11:8] == 4'b0001 && rights_local[2],
          "REPAIR_STATUS not busy during the self-test");
    repeat (400) @(posedge clk);
    check(repair_status[11:8] == 4'b0010, $sformatf(
          "REPAIR_STATUS 0x%h after self-test", repair_status[11:8]));
    check(selftest_count[2] == 1 && !rights_local[2], "self-test not run once");
    rebind_length[22+:11] <= 11'd30;
    repair_ctrl_rebind[2] <= 1'b1;
    @(posedge clk);
    repair_ctrl_rebind[2] <= 1'b0;
    repeat (2) @(posedge clk);
    check(rights_host[2], "rebind without the host's rights");
    repeat (100) @(posedge clk);
    check(repair_status[11:8] == 4'b0100, $sformatf(
          "REPAIR_STATUS 0x%h after rebind", repair_status[11:8]));
    check(rebinds.size() == 1 && rebinds[0].target == 2 && rebinds[0].length == 30,
          "rebind not of core 2, 30 bundles");
    engine_fail[2] = 1'b1;
    repair_ctrl_rebind[2] <= 1'b1;
    @(posedge clk);
    repair_ctrl_rebind[2] <= 1'b0;
    repeat (100) @(posedge clk);
    check(repair_status[11:8] == 4'b1000, $sformatf(
          "REPAIR_STATUS 0x%h after a failed rebind", repair_status[11:8]));
    ok = 1'b1;
  endtask

  // a REPAIR_CTRL write of core k, with CTRL.START of the core in the same cycle if asked
  task automatic repair_write(int k, bit selftest, bit with_start);
    logic [NC-1:0] select;
    select = NC'(1) << k;
    if (selftest) repair_ctrl_selftest <= repair_ctrl_selftest | select;
    else repair_ctrl_rebind <= repair_ctrl_rebind | select;
    if (with_start) core_start_request <= core_start_request | select;
    @(posedge clk);
    repair_ctrl_selftest <= repair_ctrl_selftest & ~select;
    repair_ctrl_rebind <= repair_ctrl_rebind & ~select;
    core_start_request <= core_start_request & ~select;
  endtask

  function automatic string repair_name(bit selftest);
    return selftest ? "SELFTEST" : "REBIND";
  endfunction

  task automatic expect_refused(int k, bit selftest, string what);
    int taken;
    int tests;
    int runs;
    logic [3:0] status;
    taken = host_taken[k];
    tests = selftest_count[k];
    runs = rebinds.size();
    status = repair_status[4*k+:4];
    repair_write(k, selftest, 1'b0);
    repeat (4) @(posedge clk);
    check(host_taken[k] == taken && selftest_count[k] == tests && rebinds.size() == runs, $sformatf(
          "core %0d REPAIR_CTRL.%s %s was taken", k, repair_name(selftest), what));
    check(repair_status[4*k+:4] == status, $sformatf(
          "core %0d REPAIR_CTRL.%s %s: REPAIR_STATUS 0x%h, was 0x%h",
          k,
          repair_name(selftest),
          what,
          repair_status[4*k+:4],
          status
          ));
  endtask

  task automatic expect_taken(int k, bit selftest, bit with_start, string what);
    int taken;
    int tests;
    int runs;
    taken = host_taken[k];
    tests = selftest_count[k];
    runs = rebinds.size();
    repair_write(k, selftest, with_start);
    repeat (3) @(posedge clk);
    check(host_taken[k] == taken + 1, $sformatf(
          "core %0d REPAIR_CTRL.%s %s not taken by the rules", k, repair_name(selftest), what));
    check(selftest ? selftest_count[k] == tests + 1 : rebinds.size() == runs + 1, $sformatf(
          "core %0d REPAIR_CTRL.%s %s did not start its run", k, repair_name(selftest), what));
    check(repair_status[4*k+:4] == 4'b0001, $sformatf(
          "core %0d REPAIR_CTRL.%s %s: REPAIR_STATUS 0x%h, expected BUSY",
          k,
          repair_name(selftest),
          what,
          repair_status[4*k+:4]
          ));
  endtask

  task automatic wait_run_end(int k, bit selftest);
    longint limit;
    limit = cycle + 2000;
    while (repair_status[4*k] && cycle < limit) @(posedge clk);
    repeat (2) @(posedge clk);
    check(repair_status[4*k+:4] == (selftest ? 4'b0010 : 4'b0100), $sformatf(
          "core %0d REPAIR_STATUS 0x%h at the end of its %s run",
          k,
          repair_status[4*k+:4],
          repair_name(
              selftest
          )
          ));
  endtask

  task automatic start_core(int k);
    core_entry_value[`PG_PC_W*k+:`PG_PC_W] <= `PG_PC_W'(5);
    core_start_request[k] <= 1'b1;
    @(posedge clk);
    core_start_request[k] <= 1'b0;
  endtask

  task automatic wait_halted(int k);
    longint limit;
    limit = cycle + 500;
    while (!(core_halted[k] && !core_running[k]) && cycle < limit) @(posedge clk);
    repeat (4) @(posedge clk);
    check(core_halted[k] && core_state[4*k+:4] == `PG_ST_HALTED, $sformatf(
          "core %0d state %0d, expected halted after its run", k, state_of(k)));
  endtask

  // REPAIR_CTRL of core k against a debug hold, a start in flight and a running core, and
  // CTRL.START against a host run in the write's cycle
  task automatic scenario_host_race(int k);
    int starts;
    $display("scenario: REPAIR_CTRL of core %0d against debug holds, starts and a running core", k);
    reset_scenario(0);
    rebind_length[11*k+:11] = 11'd12;

    // a debug resume, step or register access holds the core
    debug_hold[k] <= 1'b1;
    @(posedge clk);
    for (int selftest = 1; selftest >= 0; selftest--) expect_refused(k, 1'(selftest), "with a debug hold");
    debug_hold[k] <= 1'b0;
    repeat (8) @(posedge clk);
    check(selftest_count[k] == 0 && rebinds.size() == 0 && repair_status[4*k+:4] == 4'd0, $sformatf(
          "core %0d ran a refused write once its debug hold ended", k));

    // the hold of another core does not refuse this one, and a start during the run is ignored
    if (NC > 1) debug_hold[(k+1)%NC] <= 1'b1;
    @(posedge clk);
    expect_taken(k, 1'b1, 1'b0, "with another core's debug hold");
    debug_hold <= '0;
    start_core(k);
    wait_run_end(k, 1'b1);
    check(start_count[k] == 0, $sformatf("core %0d started during its host self-test", k));
    expect_taken(k, 1'b0, 1'b0, "on a stopped core");
    wait_run_end(k, 1'b0);

    // the core runs
    start_core(k);
    repeat (10) @(posedge clk);
    check(core_running[k], $sformatf("core %0d does not run after CTRL.START", k));
    for (int selftest = 1; selftest >= 0; selftest--) expect_refused(k, 1'(selftest), "while the core runs");
    wait_halted(k);

    // a start in flight: CTRL.START taken in the cycle before the write
    for (int selftest = 1; selftest >= 0; selftest--) begin
      starts = start_count[k];
      start_core(k);
      expect_refused(k, 1'(selftest), "in the cycle after CTRL.START");
      check(start_count[k] == starts + 1, $sformatf("core %0d not started by CTRL.START", k));
      wait_halted(k);
    end

    // CTRL.START in the write's cycle loses to the host run
    for (int selftest = 1; selftest >= 0; selftest--) begin
      starts = start_count[k];
      expect_taken(k, 1'(selftest), 1'b1, "with CTRL.START in its cycle");
      wait_run_end(k, 1'(selftest));
      check(start_count[k] == starts, $sformatf(
            "core %0d started by a CTRL.START that met REPAIR_CTRL.%s", k, repair_name(1'(selftest))));
      start_core(k);
      repeat (4) @(posedge clk);
      check(start_count[k] == starts + 1, $sformatf("core %0d not started after its host run", k));
      wait_halted(k);
    end
  endtask

  // a task beyond the limits is unassigned and its core idles
  task automatic scenario_limits();
    bit ok;
    $display("scenario: task 1 crosses the defect record");
    reset_scenario(2);
    task_words[256+32*3+:32] = 32'hFF00;
    boot(ok);
    if (!ok) return;
    check(boot_error && unassigned(1), "task 1 not unassigned with STATUS.ERROR");
    check(state_of(1) == `PG_ST_IDLE, $sformatf("core 1 state %0d, expected idle", state_of(1)));
    expect_running(0, 0);
    check(find_move(1, 1, 1, 1) < 0, "core 1 loaded a task beyond the limits");
  endtask

  // a one-core cluster whose guard declines ends boot with a report (R2-6)
  task automatic scenario_single_declined();
    bit ok;
    $display("scenario: the only core's guard declines");
    reset_scenario(1);
    kat_ok[0] = 1'b0;
    boot(ok);
    if (!ok) return;
    check(boot_error && unassigned(0), "task 0 not unassigned with STATUS.ERROR");
    check(state_of(0) == `PG_ST_GUARD_DECLINED, $sformatf(
          "core 0 state %0d, expected guard declined", state_of(0)));
    check(start_seen[0] < 0 && transfers.size() == 0, "core 0 loaded or started");
    expect_coord(0, 0, 0, 1);
  endtask

  // the only core lacks a class: it is master but finds no host
  task automatic scenario_single_failed();
    bit ok;
    $display("scenario: the only core lacks the MAC class of its task");
    reset_scenario(1);
    task_entry(0, 4'b1101, 20);
    class_healthy[3:0] = 4'b1011;
    boot(ok);
    if (!ok) return;
    check(boot_error && unassigned(0), "task 0 not unassigned with STATUS.ERROR");
    check(state_of(0) == `PG_ST_REPAIR_FAILED, $sformatf(
          "core 0 state %0d, expected self-repair failed", state_of(0)));
    check(remaps.size() == 0 && start_seen[0] < 0, "task 0 remapped or core 0 started");
    expect_coord(1, 0, 1, 1);
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    scenario_healthy();
    scenario_rebind_no_selftest();
    if (NC >= 3) begin
      scenario_spare(1'b0);
      scenario_spare(1'b1);
      scenario_swap();
      scenario_swap_redo(1'b0);
      scenario_swap_redo(1'b1);
      scenario_foreign();
      scenario_watchdog();
      scenario_load_error();
      scenario_barrier();
      scenario_barrier_abort();
      scenario_revoke_abort();
      scenario_no_candidate();
      scenario_host();
      scenario_limits();
    end else begin
      scenario_single_declined();
      scenario_single_failed();
    end
    scenario_host_race(NC - 1);
    if (errors == 0) $display("coord unit: PASS");
    else $error("coord unit: %0d errors", errors);
    $finish;
  end

endmodule
