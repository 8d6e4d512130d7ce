`include "pg_defs.vh"

module pg_engine #(
    // the engine serves any target core, so its own index is not needed
    /* verilator lint_off UNUSEDPARAM */
    parameter CORE_ID = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_CORES = 4,
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_CORES*NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_CORES * NUM_UNITS{3'b111}}
) (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [ 2:0] target,
    input  wire [10:0] length,
    output wire        busy,
    output wire        done,
    output wire        error,
    output wire        progress,
    output wire [31:0] marked,
    output wire [31:0] cycles,
    input  wire        kat_start,
    output wire        kat_done,
    output wire        kat_pass,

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

  localparam NU = NUM_UNITS;
  localparam IW = 3;
  localparam BUNDLE_W = NU * `PG_SLOT_W;
  localparam OPS_W = NU * `PG_OPS_W;
  localparam TWO_BEATS = (BUNDLE_W > `PG_BUS_DW);
  localparam HIGH_W = TWO_BEATS ? BUNDLE_W - `PG_BUS_DW : 1;
  localparam PADDED_W = 3 * `PG_BUS_DW;
  localparam INDEX_W = 11;
  localparam IN_DEPTH = 4;
  localparam OUT_DEPTH = 4;
  localparam TAG_DEPTH = 8;
  localparam CREDIT_W = 3;
  localparam OUT_W = BUNDLE_W + `PG_PC_W + 2;
  localparam FMAP_BEATS = 3;
  localparam [INDEX_W-1:0] DEPTH_LIMIT = `PG_PTCM_DEPTH;
  localparam [`PG_BUS_LEN_W-1:0] BUNDLE_LEN = TWO_BEATS ? 4'd1 : 4'd0;
  localparam [`PG_BUS_LEN_W-1:0] FMAP_LEN = FMAP_BEATS - 1;
  localparam [`PG_BUS_AW-1:0] REPAIR_BASE = `PG_ADDR_CSR_BASE + {16'd0, `PG_REG_REPAIR_BASE};
  localparam [`PG_BUS_AW-1:0] MARK_OFFSET = `PG_MARK_OFFSET;

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_FMAP = 2'd1;
  localparam [1:0] MODE_RUN = 2'd2;
  localparam [1:0] MODE_KAT = 2'd3;

  localparam [1:0] TAG_FMAP = 2'd0;
  localparam [1:0] TAG_READ = 2'd1;
  localparam [1:0] TAG_WRITE = 2'd2;

  localparam [2:0] STEP_WAIT = 3'd0;
  localparam [2:0] STEP_NEED = 3'd1;
  localparam [2:0] STEP_CAP = 3'd2;
  localparam [2:0] STEP_SEARCH = 3'd3;
  localparam [2:0] STEP_EMIT = 3'd4;

  reg [1:0] mode_reg;
  reg [2:0] target_reg;
  reg [INDEX_W-1:0] length_reg;
  reg error_reg;
  reg done_reg;
  reg progress_reg;
  reg [31:0] marked_reg;
  reg [31:0] cycles_reg;
  reg kat_done_reg;
  reg kat_fail_reg;
  reg check_pass_reg;

  reg [OPS_W-1:0] unit_ops_reg;
  reg [OPS_W-1:0] fmap_op_reg;
  reg [2*NU-1:0] fmap_mux_reg;
  reg [`PG_MAX_UNITS*32-1:0] fmap_path_reg;

  // built-in known-answer set
  wire [OPS_W-1:0] kat_unit_ops;
  wire [OPS_W-1:0] kat_fmap_op;
  wire [2*NU-1:0] kat_fmap_mux;
  wire [`PG_MAX_UNITS*32-1:0] kat_fmap_path;
  wire [`PG_PC_W-1:0] kat_length;
  reg [`PG_PC_W-1:0] kat_in_index_reg;
  reg [`PG_PC_W-1:0] kat_out_index_reg;
  wire [BUNDLE_W-1:0] kat_bundle;
  wire [BUNDLE_W-1:0] kat_answer;
  wire kat_answer_mark;

  pg_engine_kat #(
      .NUM_UNITS(NU)
  ) u_kat (
      .bundle_index(kat_in_index_reg),
      .answer_index(kat_out_index_reg),
      .length      (kat_length),
      .unit_ops    (kat_unit_ops),
      .fmap_op     (kat_fmap_op),
      .fmap_mux    (kat_fmap_mux),
      .fmap_path   (kat_fmap_path),
      .bundle      (kat_bundle),
      .answer      (kat_answer),
      .answer_mark (kat_answer_mark)
  );

  wire check_pass = check_pass_reg;
  wire running = (mode_reg != MODE_IDLE);
  wire step_enable = running;
  wire run_mode = (mode_reg == MODE_RUN);
  wire kat_mode = (mode_reg == MODE_KAT);

  // a target past the last core takes no operator, so every operation is illegal there
  reg [OPS_W-1:0] target_unit_ops;
  integer core;

  always @* begin
    target_unit_ops = {OPS_W{1'b0}};
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (target == core[2:0]) begin
        target_unit_ops = UNIT_OPS[core*OPS_W+:OPS_W];
      end
    end
  end

  // input bundles
  wire in_push;
  wire in_ready;
  wire [BUNDLE_W-1:0] in_data;
  wire in_valid;
  wire in_pop;
  wire [BUNDLE_W-1:0] in_bundle;

  pg_fifo #(
      .WIDTH(BUNDLE_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(in_push),
      .s_ready(in_ready),
      .s_data (in_data),
      .m_valid(in_valid),
      .m_ready(in_pop),
      .m_data (in_bundle)
  );

  // output bundles: bundle, index, changed, marked
  wire out_push;
  wire out_ready;
  wire [OUT_W-1:0] out_data;
  wire out_valid;
  wire out_pop;
  wire [OUT_W-1:0] out_entry;

  pg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_data),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data (out_entry)
  );

  wire [BUNDLE_W-1:0] out_bundle = out_entry[OUT_W-1-:BUNDLE_W];
  wire [`PG_PC_W-1:0] out_index = out_entry[2+:`PG_PC_W];
  wire out_changed = out_entry[1];
  wire out_marked = out_entry[0];

  // bundle steps: match, need, capability, search, emit
  reg [2:0] step_reg;
  reg [BUNDLE_W-1:0] bundle_reg;
  reg [`PG_PC_W-1:0] bundle_index_reg;

  wire prep_illegal;
  wire [NU-1:0] prep_nop;
  wire [NU-1:0] prep_store;
  wire [NU-1:0] prep_node;
  wire [NU*NU-1:0] prep_cap_stay;
  wire [NU*NU-1:0] prep_cap_move;
  wire search_busy;
  wire search_done;
  wire search_failed;
  wire [NU*IW-1:0] search_placement;

  // rewritten bundle, slot by slot from the placement
  reg [NU*IW-1:0] identity;
  reg [BUNDLE_W-1:0] rewritten;
  reg [IW-1:0] source;
  integer u;
  integer s;

  always @* begin
    identity = {NU * IW{1'b0}};
    rewritten = {BUNDLE_W{1'b0}};
    source = {IW{1'b0}};
    for (u = 0; u < NU; u = u + 1) begin
      identity[u*IW+:IW] = u[IW-1:0];
      source = search_placement[u*IW+:IW];
      for (s = 0; s < NU; s = s + 1) begin
        if (source == s[IW-1:0]) begin
          rewritten[u*`PG_SLOT_W+:`PG_SLOT_W] = bundle_reg[s*`PG_SLOT_W+:`PG_SLOT_W];
        end
      end
    end
  end

  wire discard = error_reg;
  wire match_step = step_enable && (run_mode || kat_mode) && !discard &&
                    (step_reg == STEP_WAIT) && in_valid && out_ready;
  wire emit_step = step_enable && (step_reg == STEP_EMIT) && (search_done || prep_illegal);
  wire history_clear = !running;

  assign in_pop = match_step || (discard && in_valid);

  pg_engine_prep #(
      .NUM_UNITS(NU),
      .NUM_REGS (NUM_REGS)
  ) u_prep (
      .clk            (clk),
      .rst_n          (rst_n),
      .history_clear  (history_clear),
      .match_enable   (match_step),
      .need_enable    (step_enable && (step_reg == STEP_NEED)),
      .cap_enable     (step_enable && (step_reg == STEP_CAP)),
      .history_push   (emit_step),
      .bundle         (in_bundle),
      .unit_ops       (unit_ops_reg),
      .fmap_op        (fmap_op_reg),
      .fmap_mux       (fmap_mux_reg),
      .fmap_path_words(fmap_path_reg),
      .placement      (prep_illegal ? identity : search_placement),
      .illegal        (prep_illegal),
      .slot_nop       (prep_nop),
      .slot_store     (prep_store),
      .unit_node      (prep_node),
      .cap_stay       (prep_cap_stay),
      .cap_move       (prep_cap_move)
  );

  pg_engine_search #(
      .NUM_UNITS(NU)
  ) u_search (
      .clk        (clk),
      .rst_n      (rst_n),
      .step_enable(step_enable),
      .start      (step_enable && (step_reg == STEP_SEARCH) && !prep_illegal),
      .cap_stay   (prep_cap_stay),
      .cap_move   (prep_cap_move),
      .slot_nop   (prep_nop),
      .slot_store (prep_store),
      .unit_node  (prep_node),
      .busy       (search_busy),
      .done       (search_done),
      .failed     (search_failed),
      .placement  (search_placement)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_WAIT;
    end else if (step_enable) begin
      case (step_reg)
        STEP_WAIT:   if (match_step) step_reg <= STEP_NEED;
        STEP_NEED:   step_reg <= STEP_CAP;
        STEP_CAP:    step_reg <= STEP_SEARCH;
        STEP_SEARCH: step_reg <= STEP_EMIT;
        STEP_EMIT:   if (emit_step) step_reg <= STEP_WAIT;
        default:     step_reg <= STEP_WAIT;
      endcase
    end else if (!running) begin
      step_reg <= STEP_WAIT;
    end
  end

  always @(posedge clk) begin
    if (match_step) begin
      bundle_reg <= in_bundle;
    end
  end

  wire emit_marked = !prep_illegal && search_failed;
  wire emit_changed = !prep_illegal && !search_failed && (search_placement != identity);

  assign out_push = emit_step && !discard;
  assign out_data = {
    emit_changed ? rewritten : bundle_reg, bundle_index_reg, emit_changed, emit_marked
  };

  always @(posedge clk) begin
    if (!running) begin
      bundle_index_reg <= {`PG_PC_W{1'b0}};
    end else if (emit_step) begin
      bundle_index_reg <= bundle_index_reg + 1'b1;
    end
  end

  // bus requests: fault map, bundle reads, bundle and mark writes
  reg req_valid_reg;
  reg [`PG_BUS_AW-1:0] req_addr_reg;
  reg req_write_reg;
  reg [`PG_BUS_LEN_W-1:0] req_len_reg;
  reg req_last_reg;
  reg [`PG_BUS_DW-1:0] req_wdata_reg;
  reg [`PG_BUS_SW-1:0] req_wstrb_reg;
  reg fmap_sent_reg;
  reg fmap_done_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [1:0] write_beat_reg;
  reg [INDEX_W-1:0] marks_sent_reg;

  wire tag_push;
  wire tag_ready;
  wire [1:0] tag_data;
  wire tag_valid;
  wire tag_pop;
  wire [1:0] tag_head;

  pg_fifo #(
      .WIDTH(2),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tag_push),
      .s_ready(tag_ready),
      .s_data (tag_data),
      .m_valid(tag_valid),
      .m_ready(tag_pop),
      .m_data (tag_head)
  );

  wire [`PG_BUS_AW-1:0] window = `PG_ADDR_PTCM_BASE + {9'd0, target_reg, 20'd0};
  wire request_free = !req_valid_reg || m_req_ready;
  // a write burst whose first beat went out is finished even after an error, so the target is not left locked
  wire burst_open = TWO_BEATS && (write_beat_reg == 2'd1);
  wire request_open = step_enable && request_free && tag_ready && (!discard || burst_open);

  // writes go first, so the output drains while reads run ahead
  wire want_fmap = (mode_reg == MODE_FMAP) && !fmap_sent_reg;
  wire want_write = run_mode && out_valid;
  wire want_read = run_mode && (read_index_reg < length_reg) && (credit_reg < IN_DEPTH);
  wire write_data_beat = want_write && out_changed && (write_beat_reg != 2'd2);
  wire write_high_beat = TWO_BEATS && (write_beat_reg == 2'd1);

  wire issue_fmap = request_open && want_fmap;
  wire issue_write = request_open && !want_fmap && want_write;
  wire issue_mark = issue_write && !write_data_beat;
  wire issue_read = request_open && !want_fmap && !want_write && want_read;
  wire issue_any = issue_fmap || issue_write || issue_read;
  wire issue_burst_end = issue_fmap || issue_read || issue_mark ||
                         (issue_write && (write_high_beat || !TWO_BEATS));

  assign tag_push = issue_burst_end;
  assign tag_data = issue_fmap ? TAG_FMAP : issue_read ? TAG_READ : TAG_WRITE;
  assign out_pop  = issue_mark || ((discard || kat_mode) && out_valid && !burst_open);

  wire [`PG_PC_W-1:0] mark_lane = {{(`PG_PC_W - 2) {1'b0}}, out_index[1:0]};
  // padded past two beats, so the pad is never empty
  // verilator lint_off UNUSEDSIGNAL
  wire [PADDED_W-1:0] out_padded = {{(PADDED_W - BUNDLE_W) {1'b0}}, out_bundle};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (issue_any) begin
      req_valid_reg <= 1'b1;
    end else if (m_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_fmap) begin
      req_addr_reg  <= REPAIR_BASE + {21'd0, target_reg, 8'd0};
      req_write_reg <= 1'b0;
      req_len_reg   <= FMAP_LEN;
      req_last_reg  <= 1'b1;
      req_wdata_reg <= {`PG_BUS_DW{1'b0}};
      req_wstrb_reg <= {`PG_BUS_SW{1'b0}};
    end else if (issue_read) begin
      req_addr_reg  <= window + {17'd0, read_index_reg[`PG_PC_W-1:0], 5'd0};
      req_write_reg <= 1'b0;
      req_len_reg   <= BUNDLE_LEN;
      req_last_reg  <= 1'b1;
      req_wdata_reg <= {`PG_BUS_DW{1'b0}};
      req_wstrb_reg <= {`PG_BUS_SW{1'b0}};
    end else if (issue_mark) begin
      req_addr_reg  <= window + MARK_OFFSET + {20'd0, out_index, 2'd0};
      req_write_reg <= 1'b1;
      req_len_reg   <= 4'd0;
      req_last_reg  <= 1'b1;
      req_wdata_reg <= {{(`PG_BUS_DW - 1) {1'b0}}, out_marked} << (32 * mark_lane);
      req_wstrb_reg <= {{(`PG_BUS_SW - 4) {1'b0}}, 4'hF} << (4 * mark_lane);
    end else if (issue_write) begin
      req_addr_reg <= window + {17'd0, out_index, write_high_beat, 4'd0};
      req_write_reg <= 1'b1;
      req_len_reg <= BUNDLE_LEN;
      req_last_reg <= write_high_beat || !TWO_BEATS;
      req_wdata_reg <= write_high_beat ? out_padded[`PG_BUS_DW+:`PG_BUS_DW] :
          out_padded[0+:`PG_BUS_DW];
      req_wstrb_reg <= {`PG_BUS_SW{1'b1}};
    end
  end

  always @(posedge clk) begin
    if (!running) begin
      write_beat_reg <= 2'd0;
    end else if (issue_mark) begin
      write_beat_reg <= 2'd0;
    end else if (issue_write) begin
      write_beat_reg <= (write_high_beat || !TWO_BEATS) ? 2'd2 : 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!running) begin
      fmap_sent_reg  <= 1'b0;
      read_index_reg <= {INDEX_W{1'b0}};
      marks_sent_reg <= {INDEX_W{1'b0}};
    end else begin
      if (issue_fmap) begin
        fmap_sent_reg <= 1'b1;
      end
      if (issue_read) begin
        read_index_reg <= read_index_reg + 1'b1;
      end
      if (issue_mark) begin
        marks_sent_reg <= marks_sent_reg + 1'b1;
      end
    end
  end

  // a credit is held from the read request until its bundle leaves the input buffer
  always @(posedge clk) begin
    if (!running) begin
      credit_reg <= {CREDIT_W{1'b0}};
    end else if (issue_read && !(in_pop && run_mode)) begin
      credit_reg <= credit_reg + 1'b1;
    end else if (!issue_read && in_pop && run_mode) begin
      credit_reg <= credit_reg - 1'b1;
    end
  end

  // responses in request order
  reg [1:0] fmap_beat_reg;
  reg read_high_reg;

  wire response = m_rsp_valid;
  wire response_ok = (m_rsp_err == `PG_RSP_OKAY);
  assign tag_pop = response && m_rsp_last;
  assign m_rsp_ready = 1'b1;

  wire read_beat = response && (tag_head == TAG_READ);
  wire read_complete = read_beat && (!TWO_BEATS || read_high_reg);

  always @(posedge clk) begin
    if (!running) begin
      read_high_reg <= 1'b0;
    end else if (read_beat) begin
      read_high_reg <= TWO_BEATS && !read_high_reg;
    end
  end

  generate
    if (TWO_BEATS) begin : g_read_two
      reg [`PG_BUS_DW-1:0] low_beat_reg;

      always @(posedge clk) begin
        if (read_beat && !read_high_reg) begin
          low_beat_reg <= m_rsp_rdata;
        end
      end

      assign in_data = kat_mode ? kat_bundle : {m_rsp_rdata[HIGH_W-1:0], low_beat_reg};
    end else begin : g_read_one
      assign in_data = kat_mode ? kat_bundle : m_rsp_rdata[BUNDLE_W-1:0];
    end
  endgenerate

  wire kat_feed = step_enable && kat_mode && (kat_in_index_reg < kat_length) && in_ready;
  assign in_push = read_complete || kat_feed;

  always @(posedge clk) begin
    if (!running) begin
      fmap_beat_reg <= 2'd0;
    end else if (response && (tag_head == TAG_FMAP)) begin
      fmap_beat_reg <= fmap_beat_reg + 1'b1;
    end
  end

  // fault map words as they arrive: beat 0 holds FMAP_OP, FMAP_MUX, FMAP_PATH_0 and FMAP_PATH_1
  always @(posedge clk) begin
    if (start && !running) begin
      unit_ops_reg <= target_unit_ops;
    end else if (kat_start && !running) begin
      unit_ops_reg  <= kat_unit_ops;
      fmap_op_reg   <= kat_fmap_op;
      fmap_mux_reg  <= kat_fmap_mux;
      fmap_path_reg <= kat_fmap_path;
    end else if (response && (tag_head == TAG_FMAP)) begin
      case (fmap_beat_reg)
        2'd0: begin
          fmap_op_reg <= m_rsp_rdata[OPS_W-1:0];
          fmap_mux_reg <= m_rsp_rdata[32+:2*NU];
          fmap_path_reg[0+:64] <= m_rsp_rdata[127:64];
        end
        2'd1: fmap_path_reg[64+:128] <= m_rsp_rdata;
        default: fmap_path_reg[192+:64] <= m_rsp_rdata[63:0];
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fmap_done_reg <= 1'b0;
    end else if (!running) begin
      fmap_done_reg <= 1'b0;
    end else if (response && m_rsp_last && (tag_head == TAG_FMAP)) begin
      fmap_done_reg <= 1'b1;
    end
  end

  // run control
  wire idle_datapath = (step_reg == STEP_WAIT) && !search_busy && !in_valid && !out_valid;
  wire run_finished = run_mode && !discard && (marks_sent_reg == length_reg) && !tag_valid;
  wire error_drained = discard && !tag_valid && !req_valid_reg && idle_datapath;
  wire kat_finished = kat_mode && (kat_out_index_reg == kat_length);

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg   <= MODE_IDLE;
      target_reg <= 3'd0;
      length_reg <= {INDEX_W{1'b0}};
      error_reg  <= 1'b0;
      done_reg   <= 1'b0;
      marked_reg <= 32'd0;
      cycles_reg <= 32'd0;
    end else begin
      done_reg <= 1'b0;
      case (mode_reg)
        MODE_IDLE: begin
          if (start) begin
            mode_reg   <= MODE_FMAP;
            target_reg <= target;
            length_reg <= (length > DEPTH_LIMIT) ? DEPTH_LIMIT : length;
            error_reg  <= 1'b0;
            marked_reg <= 32'd0;
            cycles_reg <= 32'd0;
          end else if (kat_start) begin
            // a failed run's error would discard the check's bundles
            mode_reg  <= MODE_KAT;
            error_reg <= 1'b0;
          end
        end
        MODE_FMAP: begin
          cycles_reg <= cycles_reg + 1'b1;
          if (error_drained) begin
            mode_reg <= MODE_IDLE;
            done_reg <= 1'b1;
          end else if (fmap_done_reg && !discard) begin
            mode_reg <= MODE_RUN;
          end
        end
        MODE_RUN: begin
          cycles_reg <= cycles_reg + 1'b1;
          if (run_finished || error_drained) begin
            mode_reg <= MODE_IDLE;
            done_reg <= 1'b1;
          end
        end
        default: begin
          if (kat_finished) begin
            mode_reg <= MODE_IDLE;
          end
        end
      endcase
      if (response && !response_ok && running && !kat_mode) begin
        error_reg <= 1'b1;
      end
      if (emit_step && run_mode && emit_marked && !discard) begin
        marked_reg <= marked_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      progress_reg <= 1'b0;
    end else begin
      progress_reg <= issue_mark;
    end
  end

  // known-answer check against the built-in answer
  always @(posedge clk) begin
    if (!rst_n) begin
      kat_in_index_reg <= {`PG_PC_W{1'b0}};
      kat_out_index_reg <= {`PG_PC_W{1'b0}};
      kat_fail_reg <= 1'b0;
      kat_done_reg <= 1'b0;
      check_pass_reg <= 1'b0;
    end else begin
      kat_done_reg <= 1'b0;
      if (kat_start && !running) begin
        kat_in_index_reg <= {`PG_PC_W{1'b0}};
        kat_out_index_reg <= {`PG_PC_W{1'b0}};
        kat_fail_reg <= 1'b0;
        check_pass_reg <= 1'b0;
      end else if (kat_mode) begin
        if (kat_feed) begin
          kat_in_index_reg <= kat_in_index_reg + 1'b1;
        end
        if (out_valid) begin
          kat_out_index_reg <= kat_out_index_reg + 1'b1;
          if ((out_bundle != kat_answer) || (out_marked != kat_answer_mark) ||
              (out_index != kat_out_index_reg)) begin
            kat_fail_reg <= 1'b1;
          end
        end
        if (kat_finished) begin
          kat_done_reg   <= 1'b1;
          check_pass_reg <= !kat_fail_reg;
        end
      end
    end
  end

  assign busy = running;
  assign done = done_reg;
  assign error = error_reg;
  assign progress = progress_reg;
  assign marked = marked_reg;
  assign cycles = cycles_reg;
  assign kat_done = kat_done_reg;
  assign kat_pass = check_pass;

  assign m_req_valid = req_valid_reg;
  assign m_req_addr = req_addr_reg;
  assign m_req_write = req_write_reg;
  assign m_req_len = req_len_reg;
  assign m_req_last = req_last_reg;
  assign m_req_wdata = req_wdata_reg;
  assign m_req_wstrb = req_wstrb_reg;

endmodule
