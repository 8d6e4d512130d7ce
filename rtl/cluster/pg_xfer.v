`include "pg_defs.vh"

module pg_xfer #(
    parameter FIFO_DEPTH  = 32,
    parameter TRACK_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [`PG_BUS_AW-1:0] chain_descriptor,
    input wire                  chain_start,

    input  wire                  direct_valid,
    output wire                  direct_ready,
    input  wire [`PG_BUS_AW-1:0] direct_source,
    input  wire [`PG_BUS_AW-1:0] direct_destination,
    input  wire [          31:0] direct_length,

    input wire abort,

    output wire                  status_busy,
    output wire                  status_done,
    output wire                  status_error,
    output wire                  status_aborted,
    output wire [           1:0] status_code,
    output wire [`PG_BUS_AW-1:0] error_address,
    output wire                  event_done,
    output wire                  event_error,
    output wire                  event_aborted,
    output wire                  chain_mode,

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

  localparam BEAT_W = `PG_BUS_AW - 4;
  localparam LEN_W = `PG_BUS_LEN_W;
  localparam CREDIT_W = $clog2(FIFO_DEPTH) + 1;
  localparam [CREDIT_W-1:0] CREDIT_TOTAL = FIFO_DEPTH;
  localparam TRACK_W = BEAT_W + 1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_DESC_REQ = 3'd1;
  localparam [STATE_W-1:0] S_DESC_WAIT = 3'd2;
  localparam [STATE_W-1:0] S_REFUSE = 3'd3;
  localparam [STATE_W-1:0] S_DRAIN = 3'd4;
  localparam [STATE_W-1:0] S_MOVE = 3'd5;
  localparam [STATE_W-1:0] S_NEXT = 3'd6;

  reg  [   STATE_W-1:0] state_reg;
  reg  [   STATE_W-1:0] state_next;
  reg                   chain_mode_reg;
  reg  [    BEAT_W-1:0] desc_addr_reg;
  reg  [    BEAT_W-1:0] next_desc_reg;
  reg  [    BEAT_W-1:0] read_addr_reg;
  reg  [    BEAT_W-1:0] read_left_reg;
  reg  [    BEAT_W-1:0] response_addr_reg;
  reg  [    BEAT_W-1:0] write_addr_reg;
  reg  [    BEAT_W-1:0] write_left_reg;
  reg                   burst_active_reg;
  reg  [     LEN_W-1:0] burst_remaining_reg;
  reg  [     LEN_W-1:0] burst_len_reg;
  reg  [  CREDIT_W-1:0] reserved_reg;
  reg                   error_seen_reg;
  reg  [           1:0] error_code_reg;
  reg  [    BEAT_W-1:0] error_beat_reg;

  reg                   req_valid_reg;
  reg  [    BEAT_W-1:0] req_beat_reg;
  reg                   req_write_reg;
  reg  [     LEN_W-1:0] req_len_reg;
  reg                   req_last_reg;
  reg  [`PG_BUS_DW-1:0] req_wdata_reg;
  reg                   req_strobe_reg;
  reg                   active_reg;

  reg                   busy_reg;
  reg                   done_reg;
  reg                   failed_reg;
  reg                   aborted_reg;
  reg  [           1:0] code_reg;
  reg  [    BEAT_W-1:0] error_address_reg;
  reg                   event_done_reg;
  reg                   event_error_reg;
  reg                   event_aborted_reg;

  wire                  request_free;
  wire                  start_chain;
  wire                  start_direct;
  wire                  abort_idle;
  wire                  abort_take;

  wire [     LEN_W-1:0] read_boundary_len;
  wire [     LEN_W-1:0] read_count_len;
  wire [     LEN_W-1:0] read_len;
  wire [       LEN_W:0] read_beats;
  wire [     LEN_W-1:0] write_boundary_len;
  wire [     LEN_W-1:0] write_count_len;
  wire [     LEN_W-1:0] write_len;
  wire [       LEN_W:0] write_beats;
  wire [  CREDIT_W-1:0] credits_free;
  wire                  read_eligible;
  wire                  write_eligible;

  wire                  issue_burst_beat;
  wire                  issue_desc;
  wire                  issue_read;
  wire                  issue_write;

  wire                  track_push;
  wire [   TRACK_W-1:0] track_push_data;
  wire                  track_pop;
  wire [   TRACK_W-1:0] track_front;
  wire                  track_ready;
  wire                  track_valid;
  wire                  track_empty;
  wire                  track_full;

  wire                  data_push;
  wire                  data_pop;
  wire [`PG_BUS_DW-1:0] data_front;
  wire                  data_discard;
  wire                  data_ready;
  wire                  data_valid;
  reg  [  CREDIT_W-1:0] data_count_reg;

  wire                  unused_inputs;
  wire                  response_fire;
  wire                  response_write;
  wire                  response_read;
  wire                  response_bad;
  wire                  move_quiet;
  wire                  direct_aligned;
  wire                  desc_aligned;
  wire                  finish_ok;
  wire                  finish_error;
  wire                  finish_refused;
  wire                  finish_abort;

  assign request_free = !req_valid_reg || m_req_ready;
  assign direct_ready = active_reg && (state_reg == S_IDLE) && !chain_start && !abort;
  assign start_chain = (state_reg == S_IDLE) && chain_start && !abort;
  assign start_direct = direct_valid && direct_ready;

  // an abort of an idle controller is answered at once and changes nothing else
  assign abort_idle = abort && (state_reg == S_IDLE);
  assign abort_take = abort && (state_reg != S_IDLE) && (state_reg != S_DRAIN);

  // burst sizing: at most 16 beats and never across a 4 KB page
  assign read_boundary_len = (read_addr_reg[7:4] == 4'hF) ? ~read_addr_reg[3:0] : 4'hF;
  assign read_count_len = (read_left_reg[BEAT_W-1:LEN_W] != {(BEAT_W - LEN_W) {1'b0}}) ? 4'hF :
      read_left_reg[LEN_W-1:0] - 1'b1;
  assign read_len = (read_boundary_len < read_count_len) ? read_boundary_len : read_count_len;
  assign read_beats = {1'b0, read_len} + 1'b1;

  assign write_boundary_len = (write_addr_reg[7:4] == 4'hF) ? ~write_addr_reg[3:0] : 4'hF;
  assign write_count_len = (write_left_reg[BEAT_W-1:LEN_W] != {(BEAT_W - LEN_W) {1'b0}}) ? 4'hF :
      write_left_reg[LEN_W-1:0] - 1'b1;
  assign write_len = (write_boundary_len < write_count_len) ? write_boundary_len : write_count_len;
  assign write_beats = {1'b0, write_len} + 1'b1;

  // reads reserve buffer space when issued, so read data is never refused
  assign credits_free = CREDIT_TOTAL - reserved_reg;
  assign read_eligible = (state_reg == S_MOVE) && !error_seen_reg && !track_full &&
      (read_left_reg != {BEAT_W{1'b0}}) && (credits_free >= {{(CREDIT_W - LEN_W - 1) {1'b0}}, read_beats});

  // a write burst starts only with all its beats buffered, so it never stalls the target
  assign write_eligible = (state_reg == S_MOVE) && !error_seen_reg && !track_full &&
      (write_left_reg != {BEAT_W{1'b0}}) && (data_count_reg >= {{(CREDIT_W - LEN_W - 1) {1'b0}}, write_beats});

  // request slot, one request per cycle. An abort stops new requests in its own cycle, but the
  // beats of a write burst already started go out, with their strobes clear.
  assign issue_burst_beat = request_free && burst_active_reg;
  assign issue_desc = request_free && !burst_active_reg && (state_reg == S_DESC_REQ) && !abort;
  assign issue_read = request_free && !burst_active_reg && read_eligible && !abort;
  assign issue_write = request_free && !burst_active_reg && !read_eligible && write_eligible && !abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_beat_reg  <= {BEAT_W{1'b0}};
      req_write_reg <= 1'b0;
      req_len_reg   <= {LEN_W{1'b0}};
      req_last_reg  <= 1'b0;
    end else if (issue_burst_beat) begin
      req_valid_reg <= 1'b1;
      req_beat_reg  <= write_addr_reg;
      req_write_reg <= 1'b1;
      req_len_reg   <= burst_len_reg;
      req_last_reg  <= (burst_remaining_reg == 4'd1);
    end else if (issue_desc) begin
      req_valid_reg <= 1'b1;
      req_beat_reg  <= desc_addr_reg;
      req_write_reg <= 1'b0;
      req_len_reg   <= {LEN_W{1'b0}};
      req_last_reg  <= 1'b1;
    end else if (issue_read) begin
      req_valid_reg <= 1'b1;
      req_beat_reg  <= read_addr_reg;
      req_write_reg <= 1'b0;
      req_len_reg   <= read_len;
      req_last_reg  <= 1'b1;
    end else if (issue_write) begin
      req_valid_reg <= 1'b1;
      req_beat_reg  <= write_addr_reg;
      req_write_reg <= 1'b1;
      req_len_reg   <= write_len;
      req_last_reg  <= (write_len == {LEN_W{1'b0}});
    end else if (m_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_burst_beat || issue_write) begin
      req_wdata_reg <= data_front;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_strobe_reg <= 1'b0;
    end else if (issue_write) begin
      req_strobe_reg <= 1'b1;
    end else if (issue_burst_beat) begin
      req_strobe_reg <= !abort && (state_reg != S_DRAIN);
    end
  end

  // write burst progress
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_active_reg    <= 1'b0;
      burst_remaining_reg <= {LEN_W{1'b0}};
      burst_len_reg       <= {LEN_W{1'b0}};
    end else if (issue_write) begin
      burst_active_reg    <= (write_len != {LEN_W{1'b0}});
      burst_remaining_reg <= write_len;
      burst_len_reg       <= write_len;
    end else if (issue_burst_beat) begin
      burst_active_reg    <= (burst_remaining_reg != 4'd1);
      burst_remaining_reg <= burst_remaining_reg - 1'b1;
    end
  end

  // outstanding requests, in issue order
  assign track_push = issue_desc || issue_read || issue_write;
  assign track_push_data = {issue_write, issue_write ? write_addr_reg : read_addr_reg};

  pg_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(track_push),
      .s_ready(track_ready),
      .s_data (track_push_data),
      .m_valid(track_valid),
      .m_ready(track_pop),
      .m_data (track_front)
  );

  assign track_empty = !track_valid;
  assign track_full = !track_ready;

  assign response_fire = m_rsp_valid && active_reg;
  assign response_write = response_fire && track_front[TRACK_W-1];
  assign response_read = response_fire && !track_front[TRACK_W-1];
  assign response_bad = response_fire && (m_rsp_err != `PG_RSP_OKAY);
  assign track_pop = response_write || (response_read && m_rsp_last);

  // data buffer between read responses and write beats
  assign data_push = response_read && (state_reg == S_MOVE) && !response_bad && !error_seen_reg;
  assign data_pop = issue_burst_beat || issue_write;

  // after an error or an abort the beats left behind are dropped before the run ends
  assign data_discard = (((state_reg == S_MOVE) && error_seen_reg) || (state_reg == S_DRAIN)) &&
      !burst_active_reg && data_valid;

  pg_fifo #(
      .WIDTH(`PG_BUS_DW),
      .DEPTH(FIFO_DEPTH)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(data_push),
      .s_ready(data_ready),
      .s_data (m_rsp_rdata),
      .m_valid(data_valid),
      .m_ready(data_pop || data_discard),
      .m_data (data_front)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      data_count_reg <= {CREDIT_W{1'b0}};
    end else if (data_push && !(data_pop || data_discard)) begin
      data_count_reg <= data_count_reg + 1'b1;
    end else if (!data_push && (data_pop || data_discard)) begin
      data_count_reg <= data_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {CREDIT_W{1'b0}};
    end else if (finish_ok || finish_error || finish_abort) begin
      reserved_reg <= {CREDIT_W{1'b0}};
    end else if (issue_read) begin
      reserved_reg <= reserved_reg + {{(CREDIT_W - LEN_W - 1) {1'b0}}, read_beats};
    end else if (data_pop) begin
      reserved_reg <= reserved_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
    end
  end

  // addresses and lengths must be whole beats
  assign direct_aligned = ({direct_source[3:0], direct_destination[3:0], direct_length[3:0]} == 12'd0);
  assign desc_aligned = ({m_rsp_rdata[32*`PG_DESC_SRC+:4], m_rsp_rdata[32*`PG_DESC_DST+:4],
                          m_rsp_rdata[32*`PG_DESC_LEN+:4]} == 12'd0);

  // end of a run
  assign move_quiet = track_empty && !burst_active_reg && !data_valid;
  assign finish_ok = (state_reg == S_NEXT) && !(chain_mode_reg && (next_desc_reg != {BEAT_W{1'b0}})) && !abort;
  assign finish_refused = ((state_reg == S_REFUSE) ||
      ((state_reg == S_DESC_WAIT) && response_read && (response_bad || !desc_aligned))) && !abort;
  assign finish_error = ((state_reg == S_MOVE) && move_quiet && error_seen_reg && !abort) || finish_refused;
  assign finish_abort = (state_reg == S_DRAIN) && move_quiet;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start_chain) begin
          state_next = S_DESC_REQ;
        end else if (start_direct) begin
          state_next = direct_aligned ? S_MOVE : S_REFUSE;
        end
      end
      S_DESC_REQ: begin
        if (issue_desc) begin
          state_next = S_DESC_WAIT;
        end
      end
      S_DESC_WAIT: begin
        if (response_read) begin
          state_next = (response_bad || !desc_aligned) ? S_IDLE : S_MOVE;
        end
      end
      S_REFUSE: begin
        state_next = S_IDLE;
      end
      S_MOVE: begin
        if (move_quiet && error_seen_reg) begin
          state_next = S_IDLE;
        end else if (move_quiet && (read_left_reg == {BEAT_W{1'b0}}) &&
                     (write_left_reg == {BEAT_W{1'b0}})) begin
          state_next = S_NEXT;
        end
      end
      S_NEXT: begin
        state_next = finish_ok ? S_IDLE : S_DESC_REQ;
      end
      S_DRAIN: begin
        if (finish_abort) begin
          state_next = S_IDLE;
        end
      end
      default: state_next = S_IDLE;
    endcase
    if (abort_take) begin
      state_next = S_DRAIN;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // addresses and counts of the current move
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_mode_reg    <= 1'b0;
      desc_addr_reg     <= {BEAT_W{1'b0}};
      next_desc_reg     <= {BEAT_W{1'b0}};
      read_addr_reg     <= {BEAT_W{1'b0}};
      read_left_reg     <= {BEAT_W{1'b0}};
      response_addr_reg <= {BEAT_W{1'b0}};
      write_addr_reg    <= {BEAT_W{1'b0}};
      write_left_reg    <= {BEAT_W{1'b0}};
    end else begin
      if (start_chain) begin
        chain_mode_reg <= 1'b1;
        desc_addr_reg  <= chain_descriptor[`PG_BUS_AW-1:4];
      end else if (start_direct) begin
        chain_mode_reg    <= 1'b0;
        desc_addr_reg     <= direct_source[`PG_BUS_AW-1:4];
        read_addr_reg     <= direct_source[`PG_BUS_AW-1:4];
        response_addr_reg <= direct_source[`PG_BUS_AW-1:4];
        write_addr_reg    <= direct_destination[`PG_BUS_AW-1:4];
        read_left_reg     <= direct_length[31:4];
        write_left_reg    <= direct_length[31:4];
      end else if ((state_reg == S_DESC_WAIT) && response_read && !response_bad) begin
        read_addr_reg     <= m_rsp_rdata[32*`PG_DESC_SRC+4+:BEAT_W];
        response_addr_reg <= m_rsp_rdata[32*`PG_DESC_SRC+4+:BEAT_W];
        write_addr_reg    <= m_rsp_rdata[32*`PG_DESC_DST+4+:BEAT_W];
        read_left_reg     <= m_rsp_rdata[32*`PG_DESC_LEN+4+:BEAT_W];
        write_left_reg    <= m_rsp_rdata[32*`PG_DESC_LEN+4+:BEAT_W];
        next_desc_reg     <= m_rsp_rdata[32*`PG_DESC_NEXT+4+:BEAT_W];
      end else if ((state_reg == S_NEXT) && !finish_ok) begin
        desc_addr_reg <= next_desc_reg;
      end else begin
        if (issue_read) begin
          read_addr_reg <= read_addr_reg + {{(BEAT_W - LEN_W - 1) {1'b0}}, read_beats};
          read_left_reg <= read_left_reg - {{(BEAT_W - LEN_W - 1) {1'b0}}, read_beats};
        end
        if (issue_write || issue_burst_beat) begin
          write_addr_reg <= write_addr_reg + 1'b1;
          write_left_reg <= write_left_reg - 1'b1;
        end
        if (response_read && (state_reg == S_MOVE)) begin
          response_addr_reg <= response_addr_reg + 1'b1;
        end
      end
    end
  end

  // first error of a run
  always @(posedge clk) begin
    if (!rst_n) begin
      error_seen_reg <= 1'b0;
      error_code_reg <= 2'b00;
      error_beat_reg <= {BEAT_W{1'b0}};
    end else if (start_chain || start_direct) begin
      error_seen_reg <= 1'b0;
    end else if (response_bad && !error_seen_reg) begin
      error_seen_reg <= 1'b1;
      error_code_reg <= m_rsp_err;
      if (response_write) begin
        error_beat_reg <= track_front[BEAT_W-1:0];
      end else if (state_reg == S_DESC_WAIT) begin
        error_beat_reg <= desc_addr_reg;
      end else begin
        error_beat_reg <= response_addr_reg;
      end
    end
  end

  // status and events
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= 1'b0;
      done_reg          <= 1'b0;
      failed_reg        <= 1'b0;
      aborted_reg       <= 1'b0;
      code_reg          <= 2'b00;
      error_address_reg <= {BEAT_W{1'b0}};
      event_done_reg    <= 1'b0;
      event_error_reg   <= 1'b0;
      event_aborted_reg <= 1'b0;
    end else begin
      event_done_reg    <= finish_ok;
      event_error_reg   <= finish_error;
      event_aborted_reg <= finish_abort || abort_idle;
      if (start_chain || start_direct) begin
        busy_reg    <= 1'b1;
        done_reg    <= 1'b0;
        failed_reg  <= 1'b0;
        aborted_reg <= 1'b0;
        code_reg    <= 2'b00;
      end else if (finish_abort) begin
        busy_reg    <= 1'b0;
        aborted_reg <= 1'b1;
      end else if (finish_ok) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end else if (finish_error) begin
        busy_reg   <= 1'b0;
        failed_reg <= 1'b1;
        if (!finish_refused) begin
          code_reg          <= error_code_reg;
          error_address_reg <= error_beat_reg;
        end else begin
          code_reg <= (state_reg == S_DESC_WAIT) && response_bad ? m_rsp_err : `PG_RSP_SLVERR;
          error_address_reg <= desc_addr_reg;
        end
      end
    end
  end

  // a ready that the credits make redundant
  assign unused_inputs  = ^{chain_descriptor[3:0], data_ready};

  assign status_busy    = busy_reg;
  assign status_done    = done_reg;
  assign status_error   = failed_reg;
  assign status_aborted = aborted_reg;
  assign status_code    = code_reg;
  assign error_address  = {error_address_reg, 4'b0000};
  assign event_done     = event_done_reg;
  assign event_error    = event_error_reg;
  assign event_aborted  = event_aborted_reg;
  assign chain_mode     = chain_mode_reg;

  assign m_req_valid    = req_valid_reg;
  assign m_req_addr     = {req_beat_reg, 4'b0000};
  assign m_req_write    = req_write_reg;
  assign m_req_len      = req_len_reg;
  assign m_req_last     = req_last_reg;
  assign m_req_wdata    = req_wdata_reg;
  assign m_req_wstrb    = {`PG_BUS_SW{req_write_reg && req_strobe_reg}};
  assign m_rsp_ready    = active_reg;

endmodule
