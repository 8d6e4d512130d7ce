`include "pg_defs.vh"

module pg_dtcm_ext (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      dtcm_ready,
    input  wire                                      s_dtcm_req_valid,
    output wire                                      s_dtcm_req_ready,
    input  wire [                    `PG_BUS_AW-1:0] s_dtcm_req_addr,
    input  wire                                      s_dtcm_req_write,
    input  wire [                 `PG_BUS_LEN_W-1:0] s_dtcm_req_len,
    input  wire                                      s_dtcm_req_last,
    input  wire [                    `PG_BUS_DW-1:0] s_dtcm_req_wdata,
    input  wire [                    `PG_BUS_SW-1:0] s_dtcm_req_wstrb,
    output wire                                      s_dtcm_rsp_valid,
    input  wire                                      s_dtcm_rsp_ready,
    output wire [                    `PG_BUS_DW-1:0] s_dtcm_rsp_rdata,
    output wire [                               1:0] s_dtcm_rsp_err,
    output wire                                      s_dtcm_rsp_last,
    output wire                                      beat_ready,
    output wire                                      beat_due,
    output wire                                      beat_write,
    output wire [                              11:0] beat_index,
    output wire [                `PG_DTCM_BANKS-1:0] beat_banks,
    output wire [`PG_DTCM_BANKS*`PG_DTCM_WORD_W-1:0] beat_write_data,
    input  wire                                      grant,
    input  wire [             `PG_DTCM_BANKS*32-1:0] bank_data,
    input  wire [                `PG_DTCM_BANKS-1:0] bank_uncorrectable
);

  localparam BANKS = `PG_DTCM_BANKS;
  localparam INDEX_WIDTH = 12;
  localparam DATA_WIDTH = 32;
  localparam WORD_WIDTH = `PG_DTCM_WORD_W;
  localparam BEAT_WIDTH = `PG_BUS_DW;
  localparam RESPONSE_DEPTH = 3;
  localparam COUNT_WIDTH = 2;
  localparam WAIT_WIDTH = 3;

  // a waiting beat becomes due early enough that merge write-backs and word locks
  // still leave it a slot by its eighth cycle
  localparam [WAIT_WIDTH-1:0] DUE_WAIT = 3'd5;

  reg                      request_valid_reg;
  reg                      request_write_reg;
  reg                      request_last_reg;
  reg  [  INDEX_WIDTH-1:0] request_index_reg;
  reg  [`PG_BUS_LEN_W-1:0] request_remaining_reg;
  reg  [   BEAT_WIDTH-1:0] request_wdata_reg;
  reg  [   `PG_BUS_SW-1:0] request_wstrb_reg;
  reg                      burst_error_reg;
  reg  [   WAIT_WIDTH-1:0] wait_count_reg;

  reg                      arrival_valid_reg;
  reg                      arrival_read_reg;
  reg                      arrival_last_reg;
  reg                      arrival_error_reg;

  reg  [   BEAT_WIDTH-1:0] response_data_reg     [0:RESPONSE_DEPTH-1];
  reg  [              1:0] response_error_reg    [0:RESPONSE_DEPTH-1];
  reg                      response_last_reg     [0:RESPONSE_DEPTH-1];
  reg  [  COUNT_WIDTH-1:0] response_count_reg;

  wire                     retire;
  wire                     accept;
  wire                     credit;
  wire [        BANKS-1:0] word_full;
  wire [        BANKS-1:0] word_partial;
  wire                     partial;
  wire                     push;
  wire                     pop;
  wire [   BEAT_WIDTH-1:0] push_data;
  wire [              1:0] push_error;
  wire [  COUNT_WIDTH-1:0] push_slot;
  wire                     unused_address;

  // strobe groups
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_word
      wire [ `PG_ECC_W-1:0] check;
      wire [DATA_WIDTH-1:0] data;

      assign data = request_wdata_reg[b*DATA_WIDTH+:DATA_WIDTH];
      assign word_full[b] = &request_wstrb_reg[b*4+:4];
      assign word_partial[b] = (|request_wstrb_reg[b*4+:4]) && !word_full[b];

      pg_secded_enc u_encode (
          .data (data),
          .check(check)
      );

      assign beat_write_data[b*WORD_WIDTH+:WORD_WIDTH] = {check, data};
    end
  endgenerate

  assign partial = |word_partial;

  // beat offered to the bank arbiter
  assign credit = ({1'b0, response_count_reg} + {2'b00, arrival_valid_reg}) < RESPONSE_DEPTH;
  assign beat_ready = request_valid_reg && credit && dtcm_ready;
  assign beat_due = beat_ready && (wait_count_reg >= DUE_WAIT);
  assign beat_write = request_write_reg;
  assign beat_index = request_index_reg;
  assign beat_banks = !request_write_reg ? {BANKS{1'b1}} : (partial ? {BANKS{1'b0}} : word_full);

  // the crossbar has decoded the upper bits, beats are 16-byte aligned
  assign unused_address = ^{s_dtcm_req_addr[`PG_BUS_AW-1:`PG_DTCM_ADDR_W], s_dtcm_req_addr[3:0]};

  assign retire = grant && (request_write_reg || (request_remaining_reg == {`PG_BUS_LEN_W{1'b0}}));
  assign s_dtcm_req_ready = rst_n && dtcm_ready && (!request_valid_reg || retire);
  assign accept = s_dtcm_req_valid && s_dtcm_req_ready;

  // request register
  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
    end else if (accept) begin
      request_valid_reg <= 1'b1;
    end else if (retire) begin
      request_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      request_write_reg     <= s_dtcm_req_write;
      request_last_reg      <= s_dtcm_req_last;
      request_index_reg     <= s_dtcm_req_addr[`PG_DTCM_ADDR_W-1:4];
      request_remaining_reg <= s_dtcm_req_write ? {`PG_BUS_LEN_W{1'b0}} : s_dtcm_req_len;
      request_wdata_reg     <= s_dtcm_req_wdata;
      request_wstrb_reg     <= s_dtcm_req_wstrb;
    end else if (grant) begin
      request_index_reg     <= request_index_reg + 1'b1;
      request_remaining_reg <= request_remaining_reg - 1'b1;
    end
  end

  // slot guarantee
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_count_reg <= {WAIT_WIDTH{1'b0}};
    end else if (grant) begin
      wait_count_reg <= {WAIT_WIDTH{1'b0}};
    end else if (beat_ready) begin
      wait_count_reg <= wait_count_reg + 1'b1;
    end
  end

  // partial strobes anywhere in a write burst fail the burst
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_error_reg <= 1'b0;
    end else if (grant && request_write_reg) begin
      burst_error_reg <= request_last_reg ? 1'b0 : (burst_error_reg || partial);
    end
  end

  // beat in flight, read data arrives in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_reg <= 1'b0;
    end else begin
      arrival_valid_reg <= grant && (!request_write_reg || request_last_reg);
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      arrival_read_reg <= !request_write_reg;
      arrival_last_reg  <= !request_write_reg ? (request_remaining_reg == {`PG_BUS_LEN_W{1'b0}}) :
          1'b1;
      arrival_error_reg <= request_write_reg && (burst_error_reg || partial);
    end
  end

  assign push = arrival_valid_reg;
  assign push_data = arrival_read_reg ? bank_data : {BEAT_WIDTH{1'b0}};
  assign push_error = (arrival_read_reg ? (|bank_uncorrectable) : arrival_error_reg) ?
      `PG_RSP_SLVERR : `PG_RSP_OKAY;
  assign pop = s_dtcm_rsp_valid && s_dtcm_rsp_ready;
  assign push_slot = response_count_reg - {1'b0, pop};

  // response queue, head in entry 0
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      response_count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      response_count_reg <= response_count_reg + {1'b0, push} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < RESPONSE_DEPTH; i = i + 1) begin
      if (push && (i[COUNT_WIDTH-1:0] == push_slot)) begin
        response_data_reg[i]  <= push_data;
        response_error_reg[i] <= push_error;
        response_last_reg[i]  <= arrival_last_reg;
      end else if (pop && (i < RESPONSE_DEPTH - 1)) begin
        response_data_reg[i]  <= response_data_reg[i+1];
        response_error_reg[i] <= response_error_reg[i+1];
        response_last_reg[i]  <= response_last_reg[i+1];
      end
    end
  end

  assign s_dtcm_rsp_valid = (response_count_reg != {COUNT_WIDTH{1'b0}});
  assign s_dtcm_rsp_rdata = response_data_reg[0];
  assign s_dtcm_rsp_err   = response_error_reg[0];
  assign s_dtcm_rsp_last  = response_last_reg[0];

endmodule
