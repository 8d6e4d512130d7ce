`include "pg_defs.vh"

module pg_coord_checker #(
    parameter int NUM_CORES = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             boot_running,
    input logic [                      1:0] repair_cfg,
    input logic [            NUM_CORES-1:0] fmap_empty,
    input logic [NUM_CORES*`PG_STATE_W-1:0] core_state,
    input logic [          NUM_CORES*4-1:0] defect_flags,
    input logic [            NUM_CORES-1:0] core_halted,
    input logic [            NUM_CORES-1:0] core_running,
    input logic [            NUM_CORES-1:0] core_start,
    input logic [            NUM_CORES-1:0] entry_write,
    input logic [            NUM_CORES-1:0] selftest_start,
    input logic [            NUM_CORES-1:0] rights_local,
    input logic [            NUM_CORES-1:0] rights_own_ptcm,
    input logic [            NUM_CORES-1:0] rights_master,
    input logic [            NUM_CORES-1:0] rights_host,
    input logic [          NUM_CORES*4-1:0] repair_status,
    input logic [            NUM_CORES-1:0] repair_ctrl_selftest,
    input logic [            NUM_CORES-1:0] repair_ctrl_rebind,
    input logic [            NUM_CORES-1:0] host_run,
    input logic [            NUM_CORES-1:0] debug_hold,
    input logic [            NUM_CORES-1:0] local_xfer_valid,
    input logic [            NUM_CORES-1:0] use_global,
    input logic [            NUM_CORES-1:0] xfer_direct_valid,
    input logic [            NUM_CORES-1:0] xfer_direct_ready,
    input logic [         NUM_CORES*32-1:0] xfer_direct_destination,
    input logic [            NUM_CORES-1:0] xfer_event_done,
    input logic [            NUM_CORES-1:0] xfer_abort,
    input logic [            NUM_CORES-1:0] xfer_aborted,
    input logic [            NUM_CORES-1:0] engine_start,
    input logic [          NUM_CORES*3-1:0] engine_target,
    input logic [            NUM_CORES-1:0] engine_done,
    input logic [            NUM_CORES-1:0] engine_error,
    input logic [                      2:0] master,
    input logic                             master_valid,
    input logic                             global_start,
    input logic                             global_busy,
    input logic [            NUM_CORES-1:0] global_revoke,
    input logic                             remap_write,
    input logic [                      2:0] remap_value
);

  logic [  NUM_CORES-1:0] program_loaded;
  logic [  NUM_CORES-1:0] data_loaded;
  logic [  NUM_CORES-1:0] rebound;
  logic [  NUM_CORES-1:0] pending_program;
  logic [  NUM_CORES-1:0] pending_data;
  logic [NUM_CORES*3-1:0] pending_core;
  logic [NUM_CORES*3-1:0] engine_core;
  logic [  NUM_CORES-1:0] engine_global;
  logic [  NUM_CORES-1:0] abort_owed;

  // aborts sent to the transfer controllers and not answered yet
  always_ff @(posedge clk) begin
    if (!rst_n) abort_owed <= '0;
    else abort_owed <= (abort_owed & ~xfer_aborted) | xfer_abort;
  end

  // shadow of the global phase's loads and rebinds per destination core, restarted by a new master
  always_ff @(posedge clk) begin
    if (!rst_n || global_start || (global_revoke != '0)) begin
      program_loaded  <= '0;
      data_loaded     <= '0;
      rebound         <= '0;
      pending_program <= '0;
      pending_data    <= '0;
      pending_core    <= '0;
      engine_core     <= '0;
      engine_global   <= '0;
    end else begin
      for (int k = 0; k < NUM_CORES; k++) begin
        logic [31:0] destination;
        destination = xfer_direct_destination[32*k+:32];
        if (xfer_direct_valid[k] && xfer_direct_ready[k]) begin
          pending_program[k] <= use_global[k] && (destination[31:28] == 4'h2);
          pending_data[k] <= use_global[k] && (destination[31:28] == 4'h1);
          pending_core[3*k+:3] <= destination[22:20];
        end
        if (xfer_event_done[k] && pending_program[k]) program_loaded[pending_core[3*k+:3]] <= 1'b1;
        if (xfer_event_done[k] && pending_data[k]) data_loaded[pending_core[3*k+:3]] <= 1'b1;
        if (engine_start[k]) begin
          engine_core[3*k+:3] <= engine_target[3*k+:3];
          engine_global[k] <= use_global[k];
        end
        if (engine_done[k] && !engine_error[k] && engine_global[k])
          rebound[engine_core[3*k+:3]] <= 1'b1;
      end
    end
  end

  // one master at most, and only during boot
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rights_master))
  else $error("coordinator: more than one repair port has master privilege");

  assert property (@(posedge clk) disable iff (!rst_n) (rights_master != '0) |-> boot_running && global_busy)
  else $error("coordinator: master privilege outside the global phase");

  assert property (@(posedge clk) disable iff (!rst_n) (rights_own_ptcm != '0) |-> boot_running)
  else $error("coordinator: program TCM privilege outside boot");

  assert property (@(posedge clk) disable iff (!rst_n) master_valid |-> defect_flags[4*master+3])
  else $error("coordinator: master elected without GUARD_PASS");

  // remap entries follow the reload and rebind of the new host
  assert property (@(posedge clk) disable iff (!rst_n) remap_write |-> global_busy &&
      program_loaded[remap_value] && data_loaded[remap_value] &&
      (rebound[remap_value] || !repair_cfg[1] || fmap_empty[remap_value]))
  else $error("coordinator: REMAP written for core %0d before its reload and rebind", remap_value);

  // aborts: only during boot, the global phase and every election wait for their answers
  assert property (@(posedge clk) disable iff (!rst_n) (xfer_abort != '0) |-> boot_running)
  else $error("coordinator: transfer controller aborted outside boot");

  assert property (@(posedge clk) disable iff (!rst_n) global_start |-> (abort_owed | xfer_abort) == '0)
  else
    $error(
        "coordinator: global phase started with an abort unanswered (0x%h)", abort_owed | xfer_abort
    );

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      master_valid
  ) |-> (abort_owed | xfer_abort) == '0)
  else
    $error("coordinator: master elected with an abort unanswered (0x%h)", abort_owed | xfer_abort);

  cover property (@(posedge clk) disable iff (!rst_n) abort_owed != '0);
  cover property (@(posedge clk) disable iff (!rst_n) $rose(master_valid));
  cover property (@(posedge clk) disable iff (!rst_n) global_revoke != '0);
  cover property (@(posedge clk) disable iff (!rst_n) remap_write);

  for (genvar k = 0; k < NUM_CORES; k++) begin : g_core
    assert property (@(posedge clk) disable iff (!rst_n) rights_master[k] |-> master_valid && (master == k))
    else $error("coordinator: core %0d has master privilege but is not the master", k);

    assert property (@(posedge clk) disable iff (!rst_n) abort_owed[k] |-> !xfer_direct_valid[k])
    else $error("coordinator: transfer requested from controller %0d while its abort is owed", k);

    assert property (@(posedge clk) disable iff (!rst_n) xfer_aborted[k] |-> abort_owed[k])
    else $error("coordinator: abort answer from controller %0d without an abort", k);

    assert property (@(posedge clk) disable iff (!rst_n) xfer_abort[k] |-> !abort_owed[k])
    else $error("coordinator: controller %0d aborted again before it answered", k);

    assert property (@(posedge clk) disable iff (!rst_n) !(local_xfer_valid[k] && use_global[k]))
    else $error("coordinator: local and global phase both request transfer controller %0d", k);

    assert property (@(posedge clk) disable iff (!rst_n) (rights_local[k] && boot_running) |->
        !(core_state[4*k+:4] inside {`PG_ST_REPAIR_DONE, `PG_ST_REPAIR_FAILED, `PG_ST_GUARD_DECLINED}))
    else $error("coordinator: core %0d keeps local-phase rights after its report", k);

    assert property (@(posedge clk) disable iff (!rst_n) rights_local[k] |-> boot_running || repair_status[4*k])
    else $error("coordinator: core %0d has local-phase rights outside boot and host self-test", k);

    assert property (@(posedge clk) disable iff (!rst_n) rights_host[k] |-> !boot_running && repair_status[4*k])
    else $error("coordinator: core %0d has the host's rights outside a host rebind", k);

    assert property (@(posedge clk) disable iff (!rst_n) rights_own_ptcm[k] |-> defect_flags[4*k+3])
    else $error("coordinator: core %0d has program TCM privilege without GUARD_PASS", k);

    assert property (@(posedge clk) disable iff (!rst_n) core_start[k] |-> core_halted[k])
    else $error("coordinator: core %0d started while not halted", k);

    assert property (@(posedge clk) disable iff (!rst_n) selftest_start[k] |-> core_halted[k] && !core_running[k])
    else $error("coordinator: self-test of core %0d started while it runs", k);

    assert property (@(posedge clk) disable iff (!rst_n) entry_write[k] |-> core_start[k])
    else $error("coordinator: ENTRY of core %0d written without a release", k);

    // a host self-test or rebinding holds its core against every other starter
    assert property (@(posedge clk) disable iff (!rst_n)
        (selftest_start[k] || (engine_start[k] && engine_target[3*k+:3] == 3'(k))) && host_run[k] |->
        core_halted[k] && !core_running[k] && !debug_hold[k])
    else $error("coordinator: host run of core %0d started on a core that is not stopped or is held by debug", k);

    assert property (@(posedge clk) disable iff (!rst_n) host_run[k] |-> core_halted[k] && !core_running[k])
    else $error("coordinator: core %0d left halted during its host run", k);

    assert property (@(posedge clk) disable iff (!rst_n) core_start[k] |-> !host_run[k])
    else $error("coordinator: core %0d started beside its host run", k);

    // REPAIR_CTRL writes outside boot and host runs that only a debug hold, or a start or a
    // core that left halted, refuses
    c_host_refused_hold :
    cover property (@(posedge clk) disable iff (!rst_n)
        (repair_ctrl_selftest[k] || repair_ctrl_rebind[k]) && !boot_running && !repair_status[4*k] &&
        core_halted[k] && !core_running[k] && !core_start[k] && debug_hold[k]);

    c_host_refused_started :
    cover property (@(posedge clk) disable iff (!rst_n)
        (repair_ctrl_selftest[k] || repair_ctrl_rebind[k]) && !boot_running && !repair_status[4*k] &&
        !debug_hold[k] && (core_start[k] || !core_halted[k] || core_running[k]));
  end

endmodule

bind pg_coord pg_coord_checker #(
    .NUM_CORES(NUM_CORES)
) u_pg_coord_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .boot_running           (boot_running),
    .repair_cfg             (repair_cfg),
    .fmap_empty             (fmap_empty),
    .core_state             (core_state),
    .defect_flags           (defect_flags),
    .core_halted            (core_halted),
    .core_running           (core_running),
    .core_start             (core_start),
    .entry_write            (entry_write),
    .selftest_start         (selftest_start),
    .rights_local           (rights_local),
    .rights_own_ptcm        (rights_own_ptcm),
    .rights_master          (rights_master),
    .rights_host            (rights_host),
    .repair_status          (repair_status),
    .repair_ctrl_selftest   (repair_ctrl_selftest),
    .repair_ctrl_rebind     (repair_ctrl_rebind),
    .host_run               (host_run),
    .debug_hold             (debug_hold),
    .local_xfer_valid       (local_xfer_valid),
    .use_global             (use_global),
    .xfer_direct_valid      (xfer_direct_valid),
    .xfer_direct_ready      (xfer_direct_ready),
    .xfer_direct_destination(xfer_direct_destination),
    .xfer_event_done        (xfer_event_done),
    .xfer_abort             (xfer_abort),
    .xfer_aborted           (xfer_aborted),
    .engine_start           (engine_start),
    .engine_target          (engine_target),
    .engine_done            (engine_done),
    .engine_error           (engine_error),
    .master                 (master),
    .master_valid           (master_valid),
    .global_start           (global_start),
    .global_busy            (global_busy),
    .global_revoke          (global_revoke),
    .remap_write            (remap_write),
    .remap_value            (remap_value)
);
