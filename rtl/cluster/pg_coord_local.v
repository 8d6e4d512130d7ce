`include "pg_defs.vh"

module pg_coord_local #(
    parameter CORE_ID = 0
) (
    input wire clk,
    input wire rst_n,

    input wire boot_begin,
    input wire boot_abort,
    input wire boot_busy,
    input wire local_go,
    input wire barrier_cut,
    input wire release_now,
    input wire selftest_enable,
    input wire rebind_enable,

    input wire        assigned,
    input wire [ 3:0] required,
    input wire [31:0] prog_addr,
    input wire [31:0] prog_len,
    input wire [31:0] data_addr,
    input wire [31:0] data_len,
    input wire [31:0] data_dst,
    input wire [ 3:0] class_healthy,
    input wire        fmap_empty,
    input wire        set_done,
    input wire        set_failed,
    input wire        revoke,

    output wire selftest_start,
    input  wire selftest_done,
    input  wire diag_done,
    output wire guard_start,
    input  wire guard_done,
    input  wire guard_port_pass,
    input  wire key_done,
    output wire kat_start,
    input  wire kat_done,
    input  wire kat_pass,

    output wire        engine_start,
    output wire [10:0] engine_length,
    input  wire        engine_done,
    input  wire        engine_error,

    output wire        xfer_valid,
    input  wire        xfer_ready,
    output wire [31:0] xfer_source,
    output wire [31:0] xfer_destination,
    output wire [31:0] xfer_length,
    input  wire        xfer_done,
    input  wire        xfer_error,

    input  wire        repair_ctrl_selftest,
    input  wire        repair_ctrl_rebind,
    input  wire [10:0] rebind_length,
    output wire [ 3:0] repair_status,
    output wire        host_run,
    input  wire        debug_hold,

    input  wire                core_start_request,
    input  wire                core_halt_request,
    input  wire [`PG_PC_W-1:0] core_entry_value,
    input  wire [`PG_PC_W-1:0] task_entry,
    input  wire                core_running,
    input  wire                core_halted,
    input  wire                core_exception,
    input  wire [         3:0] core_cause,
    output wire                core_start,
    output wire [`PG_PC_W-1:0] core_entry,
    output wire                core_halt_req,
    output wire                entry_write,

    output wire [`PG_STATE_W-1:0] state_code,
    output wire                   reported,
    output wire                   repaired,
    output wire                   declined,
    output wire                   failed,
    output wire                   candidate,
    output wire                   host_allowed,
    output wire [            3:0] defect_flags,
    output wire                   rights_local,
    output wire                   rights_own_ptcm,
    output wire                   rights_host,
    output wire                   task_ended,
    output wire                   progress_write,
    output wire [            2:0] progress_value
);

  localparam WORD_W = 32;
  localparam [WORD_W-1:0] PTCM_ADDR = `PG_ADDR_PTCM_BASE | (CORE_ID << `PG_WINDOW_SHIFT);
  localparam [WORD_W-1:0] DTCM_ADDR = `PG_ADDR_DTCM_BASE | (CORE_ID << `PG_WINDOW_SHIFT);

  localparam STATE_W = 5;
  localparam [STATE_W-1:0] L_STARTUP = 5'd0;
  localparam [STATE_W-1:0] L_STOP = 5'd1;
  localparam [STATE_W-1:0] L_SELFTEST = 5'd2;
  localparam [STATE_W-1:0] L_GUARD_START = 5'd3;
  localparam [STATE_W-1:0] L_GUARD = 5'd4;
  localparam [STATE_W-1:0] L_GUARD_CHECK = 5'd5;
  localparam [STATE_W-1:0] L_CLASS = 5'd6;
  localparam [STATE_W-1:0] L_PROGRAM = 5'd7;
  localparam [STATE_W-1:0] L_PROGRAM_WAIT = 5'd8;
  localparam [STATE_W-1:0] L_DATA = 5'd9;
  localparam [STATE_W-1:0] L_DATA_WAIT = 5'd10;
  localparam [STATE_W-1:0] L_REBIND = 5'd11;
  localparam [STATE_W-1:0] L_REBIND_WAIT = 5'd12;
  localparam [STATE_W-1:0] L_DONE = 5'd13;
  localparam [STATE_W-1:0] L_FAILED = 5'd14;
  localparam [STATE_W-1:0] L_DECLINED = 5'd15;
  localparam [STATE_W-1:0] L_RUNNING = 5'd16;
  localparam [STATE_W-1:0] L_HALTED = 5'd17;
  localparam [STATE_W-1:0] L_EXCEPTION = 5'd18;
  localparam [STATE_W-1:0] L_IDLE = 5'd19;
  localparam [STATE_W-1:0] L_DIAG = 5'd20;
  localparam [STATE_W-1:0] L_GUARD_SETTLE = 5'd21;

  // host repair requests outside boot
  localparam HOST_W = 2;
  localparam [HOST_W-1:0] H_IDLE = 2'd0;
  localparam [HOST_W-1:0] H_SELFTEST = 2'd1;
  localparam [HOST_W-1:0] H_REBIND = 2'd2;
  localparam [HOST_W-1:0] H_DIAG = 2'd3;

  reg  [    STATE_W-1:0] state_reg;
  reg  [    STATE_W-1:0] state_next;
  reg  [     HOST_W-1:0] host_reg;
  reg  [     HOST_W-1:0] host_next;
  reg                    selftest_start_reg;
  reg                    guard_start_reg;
  reg                    kat_start_reg;
  reg                    engine_start_reg;
  reg  [           10:0] engine_length_reg;
  reg                    start_reg;
  reg  [   `PG_PC_W-1:0] entry_reg;
  reg                    entry_write_reg;
  reg                    halt_reg;
  reg                    seen_running_reg;
  reg                    exception_seen_reg;
  reg                    diag_flag_reg;
  reg                    kat_flag_reg;
  reg                    port_flag_reg;
  reg                    guard_flag_reg;
  reg                    kat_seen_reg;
  reg                    guard_seen_reg;
  reg                    key_seen_reg;
  reg                    lost_reg;
  reg                    no_host_reg;
  reg  [            3:0] status_reg;
  reg  [`PG_STATE_W-1:0] code;

  wire                   stopped;
  wire                   host_start;
  wire                   halted_now;
  wire                   engine_failed;
  wire                   classes_missing;
  wire                   rebind_needed;
  wire                   guard_pass;
  wire                   is_reported;
  wire                   in_local;
  wire                   local_begin;
  wire                   host_selftest;
  wire                   host_rebind;
  wire                   unused_bits;

  assign stopped = core_halted && !core_running;
  // a core without diagnosis stays halted until a host self-test completes it, and a host run taken in
  // the same cycle wins over the start
  assign host_start = core_start_request && !boot_busy && (state_reg != L_RUNNING) && (host_reg == H_IDLE) &&
      !no_host_reg && !host_selftest && !host_rebind;
  assign halted_now = seen_running_reg && stopped;

  // the engine's error level belongs to the previous run until the start has been taken. It rises at the
  // failing response, while the engine still takes the responses owed, so a run ends only on done
  assign engine_failed = engine_error && !engine_start_reg;

  assign classes_missing = (required & ~class_healthy) != 4'd0;
  assign rebind_needed = rebind_enable && !fmap_empty;
  assign guard_pass = kat_pass && guard_port_pass && (key_seen_reg || key_done);

  assign is_reported = (state_reg == L_DONE) || (state_reg == L_FAILED) || (state_reg == L_DECLINED);
  assign in_local = (state_reg == L_STOP) || (state_reg == L_SELFTEST) || (state_reg == L_DIAG) ||
      (state_reg == L_GUARD_START) || (state_reg == L_GUARD) || (state_reg == L_GUARD_SETTLE) ||
      (state_reg == L_GUARD_CHECK) || (state_reg == L_CLASS) ||
      (state_reg == L_PROGRAM) || (state_reg == L_PROGRAM_WAIT) || (state_reg == L_DATA) ||
      (state_reg == L_DATA_WAIT) || (state_reg == L_REBIND) || (state_reg == L_REBIND_WAIT);

  // a start, or a debug resume, step or register access, may have taken the halted core since the
  // register write was checked, so a run is taken only on a core that is still stopped and free
  assign host_selftest = repair_ctrl_selftest && !boot_busy && (host_reg == H_IDLE) && stopped && !start_reg &&
      !debug_hold;
  assign host_rebind = repair_ctrl_rebind && !repair_ctrl_selftest && !boot_busy && (host_reg == H_IDLE) &&
      stopped && !start_reg && !debug_hold;

  // a host self-test or rebinding keeps the self-test unit and the engine, so the local phase waits for its end
  assign local_begin = local_go && stopped && (host_reg == H_IDLE);

  // boot sequence of this core
  always @(*) begin
    state_next = state_reg;
    if (boot_begin) begin
      state_next = L_STOP;
    end else if (host_start) begin
      state_next = L_RUNNING;
    end else if (barrier_cut && (!is_reported || !diag_flag_reg)) begin
      state_next = L_FAILED;
    end else if (set_failed) begin
      state_next = L_FAILED;
    end else if (set_done) begin
      state_next = L_DONE;
    end else begin
      case (state_reg)
        L_STOP: begin
          if (boot_abort) begin
            state_next = L_STARTUP;
          end else if (local_begin) begin
            state_next = selftest_enable ? L_SELFTEST : L_GUARD_START;
          end
        end
        L_SELFTEST: begin
          if (selftest_done) begin
            state_next = L_DIAG;
          end
        end
        L_DIAG: begin
          state_next = L_GUARD_START;
        end
        L_GUARD_START: begin
          state_next = diag_flag_reg ? L_GUARD : L_DECLINED;
        end
        L_GUARD: begin
          if ((kat_seen_reg || kat_done) && (guard_seen_reg || guard_done)) begin
            state_next = L_GUARD_SETTLE;
          end
        end
        L_GUARD_SETTLE: begin
          state_next = L_GUARD_CHECK;
        end
        L_GUARD_CHECK: begin
          state_next = guard_pass ? L_CLASS : L_DECLINED;
        end
        L_CLASS: begin
          if (!assigned) begin
            state_next = L_DONE;
          end else if (classes_missing) begin
            state_next = L_FAILED;
          end else begin
            state_next = L_PROGRAM;
          end
        end
        L_PROGRAM: begin
          if (xfer_ready) begin
            state_next = L_PROGRAM_WAIT;
          end
        end
        L_PROGRAM_WAIT: begin
          if (xfer_error) begin
            state_next = L_FAILED;
          end else if (xfer_done) begin
            state_next = L_DATA;
          end
        end
        L_DATA: begin
          if (xfer_ready) begin
            state_next = L_DATA_WAIT;
          end
        end
        L_DATA_WAIT: begin
          if (xfer_error) begin
            state_next = L_FAILED;
          end else if (xfer_done) begin
            state_next = L_REBIND;
          end
        end
        L_REBIND: begin
          state_next = rebind_needed ? L_REBIND_WAIT : L_DONE;
        end
        L_REBIND_WAIT: begin
          if (engine_done && engine_failed) begin
            state_next = L_FAILED;
          end else if (engine_done) begin
            state_next = L_DONE;
          end
        end
        L_DONE: begin
          if (release_now) begin
            state_next = assigned ? L_RUNNING : L_IDLE;
          end
        end
        L_DECLINED: begin
          if (release_now && !assigned) begin
            state_next = L_IDLE;
          end
        end
        L_HALTED: begin
          // the debug module resumes or steps a halted core without the coordinator
          if (core_running) begin
            state_next = L_RUNNING;
          end
        end
        L_RUNNING: begin
          if (halted_now) begin
            state_next = (exception_seen_reg && (core_cause == `PG_CAUSE_UNREPAIR)) ? L_EXCEPTION : L_HALTED;
          end
        end
        default: begin
          state_next = state_reg;
        end
      endcase
    end
  end

  always @(*) begin
    host_next = host_reg;
    case (host_reg)
      H_IDLE: begin
        if (host_selftest) begin
          host_next = H_SELFTEST;
        end else if (host_rebind) begin
          host_next = H_REBIND;
        end
      end
      H_SELFTEST: begin
        if (selftest_done) begin
          host_next = H_DIAG;
        end
      end
      H_DIAG: begin
        host_next = H_IDLE;
      end
      H_REBIND: begin
        if (engine_done) begin
          host_next = H_IDLE;
        end
      end
      default: begin
        host_next = H_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= L_STARTUP;
      host_reg           <= H_IDLE;
      selftest_start_reg <= 1'b0;
      guard_start_reg    <= 1'b0;
      kat_start_reg      <= 1'b0;
      engine_start_reg   <= 1'b0;
      engine_length_reg  <= 11'd0;
      start_reg          <= 1'b0;
      entry_reg          <= {`PG_PC_W{1'b0}};
      entry_write_reg    <= 1'b0;
      halt_reg           <= 1'b0;
      seen_running_reg   <= 1'b0;
      exception_seen_reg <= 1'b0;
      status_reg         <= 4'd0;
    end else begin
      state_reg <= state_next;
      host_reg <= host_next;
      selftest_start_reg <= ((state_reg == L_STOP) && (state_next == L_SELFTEST)) || host_selftest;
      guard_start_reg <= (state_reg == L_GUARD_START) && (state_next == L_GUARD);
      kat_start_reg <= (state_reg == L_GUARD_START) && (state_next == L_GUARD);
      engine_start_reg <= ((state_reg == L_REBIND) && (state_next == L_REBIND_WAIT)) || host_rebind;
      start_reg <= ((state_reg == L_DONE) && (state_next == L_RUNNING)) || host_start;
      entry_write_reg <= (state_reg == L_DONE) && (state_next == L_RUNNING);

      if (host_rebind) begin
        engine_length_reg <= rebind_length;
      end else if (state_reg == L_REBIND) begin
        engine_length_reg <= prog_len[10:0];
      end

      if (release_now) begin
        entry_reg <= task_entry;
      end else if (host_start) begin
        entry_reg <= core_entry_value;
      end

      if (boot_begin || (core_halt_request && !boot_busy)) begin
        halt_reg <= 1'b1;
      end else if (core_halted) begin
        halt_reg <= 1'b0;
      end

      // a halted flag left from the previous run must not end the next one before it starts
      if (start_reg || (state_reg != L_RUNNING)) begin
        seen_running_reg <= 1'b0;
      end else if (core_running) begin
        seen_running_reg <= 1'b1;
      end

      // an unrepairable operation halts the core with an exception
      if (start_reg) begin
        exception_seen_reg <= 1'b0;
      end else if (core_exception) begin
        exception_seen_reg <= 1'b1;
      end

      // status of host requests: busy, self-test done, rebind done, rebind error
      if (host_selftest || host_rebind) begin
        status_reg <= 4'b0001;
      end else if (host_reg == H_DIAG) begin
        status_reg <= 4'b0010;
      end else if ((host_reg == H_REBIND) && engine_done && engine_failed) begin
        status_reg <= 4'b1000;
      end else if ((host_reg == H_REBIND) && engine_done) begin
        status_reg <= 4'b0100;
      end
    end
  end

  // defect flags and privilege of this core
  always @(posedge clk) begin
    if (!rst_n) begin
      diag_flag_reg  <= 1'b0;
      kat_flag_reg   <= 1'b0;
      port_flag_reg  <= 1'b0;
      guard_flag_reg <= 1'b0;
      kat_seen_reg   <= 1'b0;
      guard_seen_reg <= 1'b0;
      key_seen_reg   <= 1'b0;
      lost_reg       <= 1'b0;
      no_host_reg    <= 1'b0;
    end else if (boot_begin) begin
      diag_flag_reg  <= 1'b0;
      kat_flag_reg   <= 1'b0;
      port_flag_reg  <= 1'b0;
      guard_flag_reg <= 1'b0;
      kat_seen_reg   <= 1'b0;
      guard_seen_reg <= 1'b0;
      key_seen_reg   <= 1'b0;
      lost_reg       <= 1'b0;
      no_host_reg    <= 1'b0;
    end else begin
      if ((state_reg == L_STOP) && local_begin && !selftest_enable) begin
        diag_flag_reg <= 1'b1;
      end
      // result levels are taken a cycle or two after their pulses, when every unit has settled them
      if ((state_reg == L_DIAG) || (host_reg == H_DIAG)) begin
        diag_flag_reg <= diag_done;
      end

      if (state_reg == L_GUARD_START) begin
        kat_seen_reg   <= 1'b0;
        guard_seen_reg <= 1'b0;
        key_seen_reg   <= 1'b0;
      end else if ((state_reg == L_GUARD) || (state_reg == L_GUARD_SETTLE)) begin
        if (kat_done) begin
          kat_seen_reg <= 1'b1;
        end
        if (guard_done) begin
          guard_seen_reg <= 1'b1;
        end
        if (key_done) begin
          key_seen_reg <= 1'b1;
        end
      end

      if (state_reg == L_GUARD_CHECK) begin
        kat_flag_reg   <= kat_pass;
        port_flag_reg  <= guard_port_pass;
        guard_flag_reg <= guard_pass;
      end

      // a core that misses the barrier or fails as master loses every privilege
      if ((barrier_cut && !is_reported) || revoke) begin
        lost_reg <= 1'b1;
      end
      if (barrier_cut && !diag_flag_reg) begin
        no_host_reg <= 1'b1;
      end else if ((host_reg == H_DIAG) && diag_done) begin
        no_host_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    case (state_reg)
      L_SELFTEST: code = `PG_ST_SELFTEST;
      L_DIAG: code = `PG_ST_SELFTEST_DONE;
      L_GUARD_START: code = `PG_ST_SELFTEST_DONE;
      L_GUARD_SETTLE: code = `PG_ST_SELFTEST_DONE;
      L_GUARD: code = `PG_ST_SELFTEST_DONE;
      L_GUARD_CHECK: code = `PG_ST_SELFTEST_DONE;
      L_CLASS: code = `PG_ST_GUARD_PASSED;
      L_PROGRAM: code = `PG_ST_LOADING;
      L_PROGRAM_WAIT: code = `PG_ST_LOADING;
      L_DATA: code = `PG_ST_LOADING;
      L_DATA_WAIT: code = `PG_ST_LOADING;
      L_REBIND: code = `PG_ST_LOADING;
      L_REBIND_WAIT: code = `PG_ST_LOADING;
      L_DONE: code = `PG_ST_REPAIR_DONE;
      L_FAILED: code = `PG_ST_REPAIR_FAILED;
      L_DECLINED: code = `PG_ST_GUARD_DECLINED;
      L_RUNNING: code = `PG_ST_RUNNING;
      L_HALTED: code = `PG_ST_HALTED;
      L_EXCEPTION: code = `PG_ST_EXCEPTION;
      L_IDLE: code = `PG_ST_IDLE;
      default: code = `PG_ST_STARTUP;
    endcase
  end

  assign selftest_start = selftest_start_reg;
  assign guard_start = guard_start_reg;
  assign kat_start = kat_start_reg;
  assign engine_start = engine_start_reg;
  assign engine_length = engine_length_reg;

  assign xfer_valid = (state_reg == L_PROGRAM) || (state_reg == L_DATA);
  assign xfer_source = (state_reg == L_DATA) ? data_addr : prog_addr;
  assign xfer_destination = (state_reg == L_DATA) ? (DTCM_ADDR | {16'd0, data_dst[15:0]}) : PTCM_ADDR;
  assign xfer_length = (state_reg == L_DATA) ? data_len : {prog_len[WORD_W-6:0], 5'd0};

  assign repair_status = {status_reg[3:1], status_reg[0] && (host_reg != H_IDLE)};
  assign host_run = (host_reg != H_IDLE) || host_selftest || host_rebind;

  assign core_start = start_reg;
  assign core_entry = entry_reg;
  assign core_halt_req = halt_reg;
  assign entry_write = entry_write_reg;

  assign state_code = code;
  assign reported = is_reported;
  assign repaired = (state_reg == L_DONE);
  assign declined = (state_reg == L_DECLINED);
  assign failed = (state_reg == L_FAILED);
  assign candidate = guard_flag_reg && !lost_reg && is_reported;
  assign host_allowed = diag_flag_reg && !no_host_reg && !lost_reg;
  assign defect_flags = {guard_flag_reg, port_flag_reg, kat_flag_reg, diag_flag_reg};

  // a host run that boot overtakes has the rights of the waiting local phase only
  assign rights_local = (in_local && !lost_reg) || (((host_reg == H_SELFTEST) || (host_reg == H_DIAG)) && !boot_busy);
  assign rights_own_ptcm = guard_flag_reg && !lost_reg && boot_busy;
  assign rights_host = (host_reg == H_REBIND) && !boot_busy;

  assign unused_bits = ^{prog_len[WORD_W-1:WORD_W-5], data_dst[WORD_W-1:16]};

  assign task_ended = (state_reg == L_RUNNING) && halted_now;
  assign progress_write = ((state_reg == L_PROGRAM_WAIT) && xfer_done && !xfer_error) ||
      ((state_reg == L_DATA_WAIT) && xfer_done && !xfer_error) ||
      ((state_reg == L_REBIND_WAIT) && engine_done && !engine_failed) ||
      ((state_reg == L_DONE) && release_now && assigned);
  assign progress_value = (state_reg == L_PROGRAM_WAIT) ? `PG_PROGRESS_PROGRAM :
      (state_reg == L_DATA_WAIT) ? `PG_PROGRESS_DATA :
      (state_reg == L_REBIND_WAIT) ? `PG_PROGRESS_REBOUND : `PG_PROGRESS_RELEASED;

endmodule
