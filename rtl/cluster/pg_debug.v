`include "pg_defs.vh"

module pg_debug #(
    parameter NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire jtag_trst_n,

    input  wire                 command_req,
    input  wire [          3:0] command_op,
    input  wire [         31:0] command_addr,
    input  wire [         31:0] command_data,
    output wire                 command_ack,
    output wire                 clock_ready,
    output wire [          3:0] result_op,
    output wire [          1:0] result_status,
    output wire [         31:0] result_data,
    output wire [NUM_CORES-1:0] clock_halted,

    input  wire                                              boot_running,
    input  wire [                 NUM_CORES*`PG_STATE_W-1:0] core_state,
    input  wire [                             NUM_CORES-1:0] core_running,
    input  wire [                             NUM_CORES-1:0] core_halted,
    input  wire [                             NUM_CORES-1:0] host_run,
    output wire [                             NUM_CORES-1:0] debug_hold,
    output wire [                             NUM_CORES-1:0] dbg_halt_req,
    output wire [                             NUM_CORES-1:0] dbg_resume,
    output wire [                             NUM_CORES-1:0] dbg_step,
    output wire [         NUM_CORES*`PG_NUM_BREAKPOINTS-1:0] dbg_bp_enable,
    output wire [NUM_CORES*`PG_NUM_BREAKPOINTS*`PG_PC_W-1:0] dbg_bp_addr,
    input  wire [                           NUM_CORES*2-1:0] dbg_halt_reason,
    input  wire [                           NUM_CORES*2-1:0] dbg_bp_hit,
    input  wire [                    NUM_CORES*`PG_PC_W-1:0] dbg_pc,
    output wire [                             NUM_CORES-1:0] dbg_reg_valid,
    output wire [                             NUM_CORES-1:0] dbg_reg_write,
    output wire [             NUM_CORES*`PG_DBG_SPACE_W-1:0] dbg_reg_space,
    output wire [                           NUM_CORES*6-1:0] dbg_reg_index,
    output wire [                          NUM_CORES*32-1:0] dbg_reg_wdata,
    input  wire [                             NUM_CORES-1:0] dbg_reg_done,
    input  wire [                             NUM_CORES-1:0] dbg_reg_error,
    input  wire [                          NUM_CORES*32-1:0] dbg_reg_rdata,

    output wire                     m_req_valid,
    input  wire                     m_req_ready,
    output wire [   `PG_BUS_AW-1:0] m_req_addr,
    output wire                     m_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_req_len,
    output wire                     m_req_last,
    output wire [   `PG_BUS_DW-1:0] m_req_wdata,
    output wire [   `PG_BUS_SW-1:0] m_req_wstrb,
    input  wire                     m_rsp_valid,
    output wire                     m_rsp_ready,
    input  wire [   `PG_BUS_DW-1:0] m_rsp_rdata,
    input  wire [              1:0] m_rsp_err,
    input  wire                     m_rsp_last
);

  localparam NC = NUM_CORES;
  localparam BP = `PG_NUM_BREAKPOINTS;
  localparam PC_W = `PG_PC_W;
  localparam OWED_W = 2;
  localparam SETTLE_CYCLES = 2'd3;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_SETTLE = 4'd0;
  localparam [STATE_W-1:0] S_IDLE = 4'd1;
  localparam [STATE_W-1:0] S_DECODE = 4'd2;
  localparam [STATE_W-1:0] S_MEM_REQ = 4'd3;
  localparam [STATE_W-1:0] S_MEM_RSP = 4'd4;
  localparam [STATE_W-1:0] S_REG = 4'd5;
  localparam [STATE_W-1:0] S_RESUME = 4'd6;
  localparam [STATE_W-1:0] S_STEP_LEAVE = 4'd7;
  localparam [STATE_W-1:0] S_STEP_HALT = 4'd8;
  localparam [STATE_W-1:0] S_DONE = 4'd9;
  localparam [STATE_W-1:0] S_DRAIN = 4'd10;
  localparam [STATE_W-1:0] S_ABORTED = 4'd11;

  // command, control and results
  reg     [    STATE_W-1:0] state_reg;
  reg     [    STATE_W-1:0] state_next;
  reg     [            1:0] settle_count_reg;
  reg     [            3:0] op_reg;
  reg     [           31:0] addr_reg;
  reg     [           31:0] data_reg;
  reg                       ack_reg;
  reg                       ready_reg;
  reg                       active_reg;
  reg                       posted_reg;
  reg     [            3:0] result_op_reg;
  reg     [            1:0] result_status_reg;
  reg     [           31:0] result_data_reg;
  reg     [         NC-1:0] halted_reg;

  // core requests
  reg     [         NC-1:0] halt_req_reg;
  reg     [         NC-1:0] resume_reg;
  reg     [         NC-1:0] step_reg;
  reg     [         NC-1:0] reg_valid_reg;
  reg                       reg_owed_reg;
  reg     [      NC*BP-1:0] bp_enable_reg;
  reg     [ NC*BP*PC_W-1:0] bp_addr_reg;
  reg     [      NC*BP-1:0] bp_port_enable_reg;
  reg     [ NC*BP*PC_W-1:0] bp_port_addr_reg;

  // initiator
  reg                       mem_valid_reg;
  reg     [     OWED_W-1:0] owed_reg;

  wire                      req_sync;
  wire                      crossing_rst_n;
  wire    [            2:0] core_index;
  wire    [            1:0] bp_index;
  wire    [            1:0] lane;
  wire                      req_fire;
  wire                      rsp_fire;
  wire                      drained;
  wire                      holding;
  wire                      op_core;
  wire                      op_bad;
  wire                      run_ok;
  wire                      reg_ok;
  wire    [           31:0] status_word;
  wire    [           31:0] bp_word;

  // selected core
  reg                       sel_exists;
  reg                       sel_halted;
  reg                       sel_running;
  reg                       sel_host_run;
  reg     [`PG_STATE_W-1:0] sel_state;
  reg     [            1:0] sel_reason;
  reg     [            1:0] sel_hit;
  reg     [       PC_W-1:0] sel_pc;
  reg                       sel_reg_done;
  reg                       sel_reg_error;
  reg     [           31:0] sel_reg_rdata;
  reg     [         BP-1:0] sel_bp_enable;
  reg     [    BP*PC_W-1:0] sel_bp_addr;
  reg     [         NC-1:0] sel_onehot;
  integer                   core;

  // finishing a command
  reg                       finish;
  reg     [            1:0] finish_status;
  reg     [           31:0] finish_data;
  reg                       set_halt;
  reg                       set_resume;
  reg                       set_step;
  reg                       set_reg;
  reg                       set_mem;
  reg                       set_bp;

  // The crossing's own reset reaches clk through a plain synchronizer, which
  // rst_n must not reset, so it has none. It follows jtag_trst_n two edges late.
  pg_sync #(
      .WIDTH(1)
  ) u_crossing_reset (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(jtag_trst_n),
      .sync_out(crossing_rst_n)
  );

  pg_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(command_req),
      .sync_out(req_sync)
  );

  assign core_index = addr_reg[`PG_DBG_ADDR_CORE];
  assign bp_index = addr_reg[1:0];
  assign lane = addr_reg[3:2];
  assign req_fire = m_req_valid && m_req_ready;
  assign rsp_fire = m_rsp_valid && m_rsp_ready && m_rsp_last;
  assign drained = !mem_valid_reg && (owed_reg == {OWED_W{1'b0}}) && !reg_owed_reg;
  assign holding = (state_reg == S_RESUME) || (state_reg == S_STEP_LEAVE) || (state_reg == S_STEP_HALT) ||
      (state_reg == S_REG) || reg_owed_reg;

  always @(*) begin
    sel_exists    = 1'b0;
    sel_halted    = 1'b0;
    sel_running   = 1'b0;
    sel_host_run  = 1'b0;
    sel_state     = {`PG_STATE_W{1'b0}};
    sel_reason    = 2'd0;
    sel_hit       = 2'd0;
    sel_pc        = {PC_W{1'b0}};
    sel_reg_done  = 1'b0;
    sel_reg_error = 1'b0;
    sel_reg_rdata = 32'd0;
    sel_bp_enable = {BP{1'b0}};
    sel_bp_addr   = {BP * PC_W{1'b0}};
    sel_onehot    = {NC{1'b0}};
    for (core = 0; core < NC; core = core + 1) begin
      if (core_index == core[2:0]) begin
        sel_exists       = 1'b1;
        sel_halted       = core_halted[core];
        sel_running      = core_running[core];
        sel_host_run     = host_run[core];
        sel_state        = core_state[core*`PG_STATE_W+:`PG_STATE_W];
        sel_reason       = dbg_halt_reason[core*2+:2];
        sel_hit          = dbg_bp_hit[core*2+:2];
        sel_pc           = dbg_pc[core*PC_W+:PC_W];
        sel_reg_done     = dbg_reg_done[core];
        sel_reg_error    = dbg_reg_error[core];
        sel_reg_rdata    = dbg_reg_rdata[core*32+:32];
        sel_bp_enable    = bp_enable_reg[core*BP+:BP];
        sel_bp_addr      = bp_addr_reg[core*BP*PC_W+:BP*PC_W];
        sel_onehot[core] = 1'b1;
      end
    end
  end

  // command decode
  assign op_core = (op_reg == `PG_DBG_OP_HALT) || (op_reg == `PG_DBG_OP_RESUME) ||
      (op_reg == `PG_DBG_OP_STEP) || (op_reg == `PG_DBG_OP_STATUS) ||
      (op_reg == `PG_DBG_OP_REG_READ) || (op_reg == `PG_DBG_OP_REG_WRITE) ||
      (op_reg == `PG_DBG_OP_BP_WRITE) || (op_reg == `PG_DBG_OP_BP_READ);
  assign op_bad = (op_reg > `PG_DBG_OP_BP_READ) || (op_core && !sel_exists);
  // the core belongs to a host self-test or rebinding from the cycle that the coordinator takes it
  assign run_ok = sel_halted && (sel_state == `PG_ST_HALTED) && !boot_running && !sel_host_run;
  assign reg_ok = sel_halted && !boot_running && !sel_host_run;

  assign status_word = {
    6'd0, sel_hit, sel_reason, sel_halted, sel_running, sel_state, {(16 - PC_W) {1'b0}}, sel_pc
  };
  assign bp_word = {
    sel_bp_enable[bp_index], {(31 - PC_W) {1'b0}}, sel_bp_addr[bp_index*PC_W+:PC_W]
  };

  always @(*) begin
    state_next    = state_reg;
    finish        = 1'b0;
    finish_status = `PG_DBG_OK;
    finish_data   = 32'd0;
    set_halt      = 1'b0;
    set_resume    = 1'b0;
    set_step      = 1'b0;
    set_reg       = 1'b0;
    set_mem       = 1'b0;
    set_bp        = 1'b0;
    case (state_reg)
      S_SETTLE: begin
        if (settle_count_reg == SETTLE_CYCLES) begin
          if (!req_sync) begin
            state_next = S_IDLE;
          end else if (posted_reg) begin
            state_next = S_DONE;
          end else begin
            state_next = S_ABORTED;
          end
        end
      end
      S_IDLE: begin
        if (req_sync) begin
          state_next = S_DECODE;
        end
      end
      S_DECODE: begin
        if (op_bad) begin
          finish        = 1'b1;
          finish_status = `PG_DBG_ERROR;
        end else begin
          case (op_reg)
            `PG_DBG_OP_HALT: begin
              finish   = 1'b1;
              set_halt = !sel_halted;
            end
            `PG_DBG_OP_RESUME: begin
              if (run_ok) begin
                set_resume = 1'b1;
                state_next = S_RESUME;
              end else begin
                finish        = 1'b1;
                finish_status = `PG_DBG_ERROR;
              end
            end
            `PG_DBG_OP_STEP: begin
              if (run_ok) begin
                set_step   = 1'b1;
                state_next = S_STEP_LEAVE;
              end else begin
                finish        = 1'b1;
                finish_status = `PG_DBG_ERROR;
              end
            end
            `PG_DBG_OP_STATUS: begin
              finish      = 1'b1;
              finish_data = status_word;
            end
            `PG_DBG_OP_REG_READ, `PG_DBG_OP_REG_WRITE: begin
              if (reg_ok) begin
                set_reg    = 1'b1;
                state_next = S_REG;
              end else begin
                finish        = 1'b1;
                finish_status = `PG_DBG_ERROR;
              end
            end
            `PG_DBG_OP_MEM_READ, `PG_DBG_OP_MEM_WRITE: begin
              set_mem    = 1'b1;
              state_next = S_MEM_REQ;
            end
            `PG_DBG_OP_BP_WRITE: begin
              finish = 1'b1;
              set_bp = 1'b1;
            end
            `PG_DBG_OP_BP_READ: begin
              finish      = 1'b1;
              finish_data = bp_word;
            end
            default: begin
              finish = 1'b1;
            end
          endcase
        end
      end
      S_MEM_REQ: begin
        if (!req_sync) begin
          state_next = S_DRAIN;
        end else if (m_req_ready) begin
          state_next = S_MEM_RSP;
        end
      end
      S_MEM_RSP: begin
        if (!req_sync) begin
          state_next = S_DRAIN;
        end else if (rsp_fire) begin
          finish = 1'b1;
          if (m_rsp_err != 2'b00) begin
            finish_status = `PG_DBG_ERROR;
          end else if (op_reg == `PG_DBG_OP_MEM_READ) begin
            finish_data = m_rsp_rdata[32*lane+:32];
          end
        end
      end
      S_REG: begin
        if (!req_sync) begin
          state_next = S_DRAIN;
        end else if (sel_reg_done) begin
          finish = 1'b1;
          if (sel_reg_error) begin
            finish_status = `PG_DBG_ERROR;
          end else if (op_reg == `PG_DBG_OP_REG_READ) begin
            finish_data = sel_reg_rdata;
          end
        end
      end
      S_RESUME: begin
        if (!req_sync) begin
          state_next = S_DRAIN;
        end else if (!sel_halted) begin
          finish = 1'b1;
        end
      end
      S_STEP_LEAVE: begin
        if (!req_sync) begin
          state_next = S_DRAIN;
        end else if (!sel_halted) begin
          state_next = S_STEP_HALT;
        end
      end
      S_STEP_HALT: begin
        if (!req_sync) begin
          state_next = S_DRAIN;
        end else if (sel_halted) begin
          finish = 1'b1;
        end
      end
      S_DONE: begin
        if (!req_sync) begin
          state_next = S_IDLE;
        end
      end
      S_DRAIN: begin
        if (drained) begin
          state_next = S_IDLE;
        end
      end
      S_ABORTED: begin
        finish        = 1'b1;
        finish_status = `PG_DBG_ERROR;
      end
      default: begin
        state_next = S_SETTLE;
      end
    endcase
    if (finish) begin
      state_next = S_DONE;
    end
  end

  // sequencing
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_SETTLE;
      settle_count_reg <= 2'd0;
      op_reg           <= `PG_DBG_OP_NOP;
      ack_reg          <= 1'b0;
      ready_reg        <= 1'b0;
      active_reg       <= 1'b0;
      halted_reg       <= {NC{1'b0}};
    end else begin
      state_reg  <= state_next;
      active_reg <= 1'b1;
      halted_reg <= core_halted;
      if (state_reg == S_SETTLE) begin
        settle_count_reg <= settle_count_reg + 2'd1;
      end
      if (((state_reg == S_IDLE) || (state_reg == S_SETTLE)) && req_sync) begin
        op_reg <= command_op;
      end
      ack_reg   <= (state_reg == S_DONE) && req_sync;
      ready_reg <= (state_reg == S_IDLE) && !req_sync && !ack_reg && drained;
    end
  end

  // the TCK side holds the command words while its request is up
  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= 32'd0;
      data_reg <= 32'd0;
    end else if (((state_reg == S_IDLE) || (state_reg == S_SETTLE)) && req_sync) begin
      addr_reg <= command_addr;
      data_reg <= command_data;
    end
  end

  // Results are not reset by rst_n, so that a reset never changes them while
  // the TCK side may be taking them. They are read only after an acknowledge.
  // The posted flag marks a result written for the request that is still up,
  // which after a reset of rst_n is acknowledged again instead of being
  // overwritten with ERROR, so it is reset by jtag_trst_n, which also drops
  // the request, and not by rst_n.
  always @(posedge clk) begin
    if (!crossing_rst_n) begin
      posted_reg <= 1'b0;
    end else if (rst_n) begin
      if (finish) begin
        posted_reg <= 1'b1;
      end else if (!req_sync && (state_reg != S_SETTLE)) begin
        posted_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      result_op_reg     <= op_reg;
      result_status_reg <= finish_status;
      result_data_reg   <= finish_data;
    end
  end

  // core requests
  always @(posedge clk) begin
    if (!rst_n) begin
      halt_req_reg  <= {NC{1'b0}};
      resume_reg    <= {NC{1'b0}};
      step_reg      <= {NC{1'b0}};
      reg_valid_reg <= {NC{1'b0}};
      reg_owed_reg  <= 1'b0;
    end else begin
      halt_req_reg  <= (halt_req_reg & ~core_halted) | (sel_onehot & {NC{set_halt}});
      resume_reg    <= sel_onehot & {NC{set_resume}};
      step_reg      <= sel_onehot & {NC{set_step}};
      reg_valid_reg <= sel_onehot & {NC{set_reg}};
      if (set_reg) begin
        reg_owed_reg <= 1'b1;
      end else if (sel_reg_done) begin
        reg_owed_reg <= 1'b0;
      end
    end
  end

  // breakpoints, passed to a core only while it is halted
  genvar gk;
  genvar gb;
  generate
    for (gk = 0; gk < NC; gk = gk + 1) begin : g_core
      for (gb = 0; gb < BP; gb = gb + 1) begin : g_bp
        always @(posedge clk) begin
          if (!rst_n) begin
            bp_enable_reg[gk*BP+gb]                 <= 1'b0;
            bp_addr_reg[(gk*BP+gb)*PC_W+:PC_W]      <= {PC_W{1'b0}};
            bp_port_enable_reg[gk*BP+gb]            <= 1'b0;
            bp_port_addr_reg[(gk*BP+gb)*PC_W+:PC_W] <= {PC_W{1'b0}};
          end else begin
            if (set_bp && sel_onehot[gk] && (bp_index == gb)) begin
              bp_enable_reg[gk*BP+gb]            <= data_reg[`PG_DBG_BP_ENABLE];
              bp_addr_reg[(gk*BP+gb)*PC_W+:PC_W] <= data_reg[PC_W-1:0];
            end
            if (core_halted[gk]) begin
              bp_port_enable_reg[gk*BP+gb]            <= bp_enable_reg[gk*BP+gb];
              bp_port_addr_reg[(gk*BP+gb)*PC_W+:PC_W] <= bp_addr_reg[(gk*BP+gb)*PC_W+:PC_W];
            end
          end
        end
      end
    end
  endgenerate

  // initiator, one beat at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_valid_reg <= 1'b0;
      owed_reg      <= {OWED_W{1'b0}};
    end else begin
      if (set_mem) begin
        mem_valid_reg <= 1'b1;
      end else if (m_req_ready) begin
        mem_valid_reg <= 1'b0;
      end
      owed_reg <= owed_reg + {{(OWED_W - 1) {1'b0}}, req_fire} - {{(OWED_W - 1) {1'b0}}, rsp_fire};
    end
  end

  assign m_req_valid   = mem_valid_reg;
  assign m_req_addr    = {addr_reg[31:2], 2'b00};
  assign m_req_write   = (op_reg == `PG_DBG_OP_MEM_WRITE);
  assign m_req_len     = {`PG_BUS_LEN_W{1'b0}};
  assign m_req_last    = 1'b1;
  assign m_req_wdata   = {4{data_reg}};
  assign m_req_wstrb   = {12'd0, 4'hF} << {lane, 2'b00};
  assign m_rsp_ready   = active_reg;

  assign command_ack   = ack_reg;
  assign clock_ready   = ready_reg;
  assign result_op     = result_op_reg;
  assign result_status = result_status_reg;
  assign result_data   = result_data_reg;
  assign clock_halted  = halted_reg;

  assign dbg_halt_req  = halt_req_reg;
  assign dbg_resume    = resume_reg;
  assign dbg_step      = step_reg;
  assign dbg_bp_enable = bp_port_enable_reg;
  assign dbg_bp_addr   = bp_port_addr_reg;
  assign dbg_reg_valid = reg_valid_reg;
  assign dbg_reg_write = {NC{op_reg == `PG_DBG_OP_REG_WRITE}};
  assign dbg_reg_space = {NC{addr_reg[`PG_DBG_ADDR_SPACE]}};
  assign dbg_reg_index = {NC{addr_reg[`PG_DBG_ADDR_INDEX]}};
  assign dbg_reg_wdata = {NC{data_reg}};
  assign debug_hold    = sel_onehot & {NC{holding}};

endmodule
