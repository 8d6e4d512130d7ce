`include "pg_defs.vh"

module pg_ptcm #(
    parameter NUM_UNITS = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            fetch_enable,
    input  wire [            `PG_PC_W-1:0] fetch_address,
    output wire [NUM_UNITS*`PG_SLOT_W-1:0] fetch_bundle,
    output wire                            fetch_mark,
    output wire                            external_busy,
    input  wire                            mark_set,
    input  wire [            `PG_PC_W-1:0] mark_index,
    input  wire                            s_ptcm_req_valid,
    output wire                            s_ptcm_req_ready,
    // the crossbar decodes the window bits, and bits 3:0 only name a byte lane
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `PG_BUS_AW-1:0] s_ptcm_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                            s_ptcm_req_write,
    input  wire [       `PG_BUS_LEN_W-1:0] s_ptcm_req_len,
    input  wire                            s_ptcm_req_last,
    // lanes above the last slot are dropped on narrow builds
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `PG_BUS_DW-1:0] s_ptcm_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          `PG_BUS_SW-1:0] s_ptcm_req_wstrb,
    output wire                            s_ptcm_rsp_valid,
    input  wire                            s_ptcm_rsp_ready,
    output wire [          `PG_BUS_DW-1:0] s_ptcm_rsp_rdata,
    output wire [                   2-1:0] s_ptcm_rsp_err,
    output wire                            s_ptcm_rsp_last
);

  localparam BUNDLE_W = NUM_UNITS * `PG_SLOT_W;
  localparam DEPTH = `PG_PTCM_DEPTH;
  localparam HALF_W = `PG_BUS_DW;
  localparam HALF_SLOTS = HALF_W / `PG_SLOT_W;
  localparam LOW_SLOTS = (NUM_UNITS < HALF_SLOTS) ? NUM_UNITS : HALF_SLOTS;
  localparam HIGH_SLOTS = NUM_UNITS - LOW_SLOTS;
  localparam TWO_HALVES = (HIGH_SLOTS > 0);
  localparam LOW_W = LOW_SLOTS * `PG_SLOT_W;
  localparam HIGH_W = (HIGH_SLOTS > 0) ? HIGH_SLOTS * `PG_SLOT_W : 1;
  localparam DATA_W = TWO_HALVES ? HALF_W : BUNDLE_W;
  localparam OFFSET_W = `PG_PC_W + 5;
  localparam RSP_DEPTH = 3;
  localparam MARK_BEAT_W = `PG_PC_W - 2;
  localparam [`PG_BUS_AW-1:0] MARK_OFFSET = `PG_MARK_OFFSET;
  localparam MARK_SPAN_W = `PG_PC_W + 2;
  localparam COUNT_W = 2;

  // request stage
  reg request_valid_reg;
  reg request_write_reg;
  reg request_range_reg;
  reg request_mark_reg;
  reg [3:0] request_mark_bits_reg;
  reg [3:0] request_mark_words_reg;
  reg request_mark_strobes_reg;
  reg [`PG_PC_W-1:0] request_bundle_reg;
  reg request_half_reg;
  reg [`PG_BUS_LEN_W-1:0] request_beats_reg;
  reg request_last_reg;
  reg request_strobes_reg;
  reg [DATA_W-1:0] request_wdata_reg;

  // low-half assembly
  reg assembly_valid_reg;
  reg [`PG_PC_W-1:0] assembly_bundle_reg;
  reg [1:0] burst_error_reg;

  // read data stage
  reg reply_valid_reg;
  reg reply_read_reg;
  reg reply_half_reg;
  reg reply_mark_reg;
  reg [3:0] reply_mark_bits_reg;
  reg [1:0] reply_error_reg;
  reg reply_last_reg;

  // response queue
  reg [HALF_W-1:0] queue_data_reg[0:RSP_DEPTH-1];
  reg [1:0] queue_error_reg[0:RSP_DEPTH-1];
  reg [RSP_DEPTH-1:0] queue_last_reg;
  reg [COUNT_W-1:0] queue_count_reg;

  // marks are storage beside the program RAM and keep their contents across rst_n like it
  reg [DEPTH-1:0] mark_reg;
  reg fetch_mark_reg;

  wire [BUNDLE_W-1:0] ram_read_data;
  wire [BUNDLE_W-1:0] ram_write_data;
  wire ram_enable;
  wire ram_write;
  wire [`PG_PC_W-1:0] ram_address;

  // beat checks
  wire request_is_final_half = TWO_HALVES ? request_half_reg : 1'b1;
  wire request_is_ignored_half = !TWO_HALVES && request_half_reg;
  wire assembly_match = assembly_valid_reg && (assembly_bundle_reg == request_bundle_reg);
  wire [1:0] write_error;

  assign write_error = request_mark_reg ? (request_mark_strobes_reg ? `PG_RSP_OKAY : `PG_RSP_SLVERR) :
                       !request_range_reg ? `PG_RSP_DECERR :
                       !request_strobes_reg ? `PG_RSP_SLVERR :
                       (TWO_HALVES && request_half_reg && !assembly_match) ? `PG_RSP_SLVERR :
                       `PG_RSP_OKAY;

  // a reply slot is reserved for every read beat and every write response
  wire room = ({1'b0, queue_count_reg} + {{COUNT_W{1'b0}}, reply_valid_reg}) < RSP_DEPTH;
  wire read_step = request_valid_reg && !request_write_reg && room;
  wire write_step = request_valid_reg && request_write_reg && (!request_last_reg || room);
  wire read_done = read_step && (request_beats_reg == {`PG_BUS_LEN_W{1'b0}});
  wire request_done = read_done || write_step;
  wire write_commit = write_step && !request_mark_reg && (write_error == `PG_RSP_OKAY) &&
                      request_is_final_half && !request_is_ignored_half;
  wire mark_commit = write_step && request_mark_reg && (write_error == `PG_RSP_OKAY);
  wire read_access = read_step && request_range_reg && !request_mark_reg;
  wire [MARK_BEAT_W-1:0] request_mark_beat = {
    request_bundle_reg[MARK_BEAT_W-2:0], request_half_reg
  };

  assign s_ptcm_req_ready = rst_n && (!request_valid_reg || request_done);
  wire accept = s_ptcm_req_valid && s_ptcm_req_ready;

  assign external_busy = read_access || write_commit;

  // request stage registers
  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
    end else if (accept) begin
      request_valid_reg <= 1'b1;
    end else if (request_done) begin
      request_valid_reg <= 1'b0;
    end
  end

  // a mark beat index sits in the low bits of the bundle and half counter
  wire accept_mark = (s_ptcm_req_addr[`PG_WINDOW_SHIFT-1:MARK_SPAN_W] ==
                      MARK_OFFSET[`PG_WINDOW_SHIFT-1:MARK_SPAN_W]);
  wire [3:0] strobe_words;
  wire [3:0] strobe_clear_words;

  genvar word;
  generate
    for (word = 0; word < 4; word = word + 1) begin : g_strobe_word
      assign strobe_words[word] = &s_ptcm_req_wstrb[4*word+:4];
      assign strobe_clear_words[word] = ~|s_ptcm_req_wstrb[4*word+:4];
    end
  endgenerate

  always @(posedge clk) begin
    if (accept) begin
      request_write_reg <= s_ptcm_req_write;
      request_range_reg <= (s_ptcm_req_addr[`PG_WINDOW_SHIFT-1:OFFSET_W] == 0);
      request_mark_reg <= accept_mark;
      request_mark_words_reg <= strobe_words;
      request_mark_strobes_reg <= &(strobe_words | strobe_clear_words);
      request_mark_bits_reg <= {
        s_ptcm_req_wdata[96], s_ptcm_req_wdata[64], s_ptcm_req_wdata[32], s_ptcm_req_wdata[0]
      };
      if (accept_mark) begin
        {request_bundle_reg, request_half_reg} <= {
          {(`PG_PC_W + 1 - MARK_BEAT_W) {1'b0}}, s_ptcm_req_addr[MARK_SPAN_W-1:4]
        };
      end else begin
        {request_bundle_reg, request_half_reg} <= s_ptcm_req_addr[OFFSET_W-1:4];
      end
      request_beats_reg   <= s_ptcm_req_len;
      request_last_reg    <= s_ptcm_req_last;
      request_strobes_reg <= &s_ptcm_req_wstrb;
      request_wdata_reg   <= s_ptcm_req_wdata[DATA_W-1:0];
    end else if (read_step) begin
      {request_bundle_reg, request_half_reg} <= {request_bundle_reg, request_half_reg} + 1'b1;
      request_beats_reg <= request_beats_reg - 1'b1;
    end
  end

  // low half waits here for its high half
  always @(posedge clk) begin
    if (!rst_n) begin
      assembly_valid_reg <= 1'b0;
    end else if (write_step && TWO_HALVES && !request_mark_reg) begin
      assembly_valid_reg <= !request_half_reg && (write_error == `PG_RSP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (write_step && !request_mark_reg && !request_half_reg) begin
      assembly_bundle_reg <= request_bundle_reg;
    end
  end

  // first error of a write burst is reported with its last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_error_reg <= `PG_RSP_OKAY;
    end else if (write_step) begin
      if (request_last_reg) begin
        burst_error_reg <= `PG_RSP_OKAY;
      end else if (burst_error_reg == `PG_RSP_OKAY) begin
        burst_error_reg <= write_error;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reply_valid_reg <= 1'b0;
    end else begin
      reply_valid_reg <= read_step || (write_step && request_last_reg);
    end
  end

  always @(posedge clk) begin
    if (read_step) begin
      reply_read_reg <= request_range_reg && !request_mark_reg;
      reply_half_reg <= request_half_reg;
      reply_mark_reg <= request_mark_reg;
      reply_mark_bits_reg <= mark_reg[{request_mark_beat, 2'd0}+:4];
      reply_error_reg <= (request_range_reg || request_mark_reg) ? `PG_RSP_OKAY : `PG_RSP_DECERR;
      reply_last_reg <= (request_beats_reg == {`PG_BUS_LEN_W{1'b0}});
    end else if (write_step) begin
      reply_read_reg  <= 1'b0;
      reply_half_reg  <= 1'b0;
      reply_mark_reg  <= 1'b0;
      reply_error_reg <= (burst_error_reg != `PG_RSP_OKAY) ? burst_error_reg : write_error;
      reply_last_reg  <= 1'b1;
    end
  end

  // half select, zero above the last slot
  reg [HALF_W-1:0] low_half_data;
  reg [HALF_W-1:0] high_half_data;

  always @* begin
    low_half_data = {HALF_W{1'b0}};
    high_half_data = {HALF_W{1'b0}};
    low_half_data[LOW_W-1:0] = ram_read_data[LOW_W-1:0];
    if (TWO_HALVES) begin
      high_half_data[HIGH_W-1:0] = ram_read_data[BUNDLE_W-1:BUNDLE_W-HIGH_W];
    end
  end

  wire [HALF_W-1:0] mark_data = {
    31'd0,
    reply_mark_bits_reg[3],
    31'd0,
    reply_mark_bits_reg[2],
    31'd0,
    reply_mark_bits_reg[1],
    31'd0,
    reply_mark_bits_reg[0]
  };
  wire [HALF_W-1:0] reply_data = reply_mark_reg ? mark_data :
                                 !reply_read_reg ? {HALF_W{1'b0}} :
                                 reply_half_reg ? high_half_data : low_half_data;

  // response queue, shifting towards entry 0
  wire queue_push = reply_valid_reg;
  wire queue_pop = s_ptcm_rsp_valid && s_ptcm_rsp_ready;
  wire [COUNT_W-1:0] queue_slot = queue_count_reg - {{(COUNT_W - 1) {1'b0}}, queue_pop};
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= {COUNT_W{1'b0}};
    end else begin
      queue_count_reg <= queue_count_reg + {{(COUNT_W - 1) {1'b0}}, queue_push} -
                         {{(COUNT_W - 1) {1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < RSP_DEPTH; entry = entry + 1) begin
      if (queue_push && (queue_slot == entry[COUNT_W-1:0])) begin
        queue_data_reg[entry]  <= reply_data;
        queue_error_reg[entry] <= reply_error_reg;
        queue_last_reg[entry]  <= reply_last_reg;
      end else if (queue_pop && (entry < RSP_DEPTH - 1)) begin
        queue_data_reg[entry]  <= queue_data_reg[entry+1];
        queue_error_reg[entry] <= queue_error_reg[entry+1];
        queue_last_reg[entry]  <= queue_last_reg[entry+1];
      end
    end
  end

  assign s_ptcm_rsp_valid = (queue_count_reg != {COUNT_W{1'b0}});
  assign s_ptcm_rsp_rdata = queue_data_reg[0];
  assign s_ptcm_rsp_err   = queue_error_reg[0];
  assign s_ptcm_rsp_last  = queue_last_reg[0];

  // ram port, the external port wins
  generate
    if (TWO_HALVES) begin : g_write_two
      reg [LOW_W-1:0] assembly_data_reg;

      always @(posedge clk) begin
        if (write_step && !request_half_reg) begin
          assembly_data_reg <= request_wdata_reg[LOW_W-1:0];
        end
      end

      assign ram_write_data = {request_wdata_reg[HIGH_W-1:0], assembly_data_reg};
    end else begin : g_write_one
      assign ram_write_data = request_wdata_reg;
    end
  endgenerate

  assign ram_enable  = external_busy || fetch_enable;
  assign ram_write   = write_commit;
  assign ram_address = external_busy ? request_bundle_reg : fetch_address;

  pg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(BUNDLE_W)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_data),
      .read_data (ram_read_data)
  );

  assign fetch_bundle = ram_read_data;

  // fallback marks
  integer mark_word;

  always @(posedge clk) begin
    if (mark_set) begin
      mark_reg[mark_index] <= 1'b1;
    end
    if (write_commit) begin
      mark_reg[request_bundle_reg] <= 1'b0;
    end
    for (mark_word = 0; mark_word < 4; mark_word = mark_word + 1) begin
      if (mark_commit && request_mark_words_reg[mark_word]) begin
        mark_reg[{request_mark_beat, mark_word[1:0]}] <= request_mark_bits_reg[mark_word];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_mark_reg <= 1'b0;
    end else if (fetch_enable && !external_busy) begin
      fetch_mark_reg <= mark_reg[fetch_address];
    end
  end

  assign fetch_mark = fetch_mark_reg;

endmodule
