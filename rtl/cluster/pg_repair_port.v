`include "pg_defs.vh"

module pg_repair_port #(
    parameter NUM_CLIENTS = 3
) (
    input wire clk,
    input wire rst_n,

    input  wire [              NUM_CLIENTS-1:0] s_req_valid,
    output wire [              NUM_CLIENTS-1:0] s_req_ready,
    input  wire [   NUM_CLIENTS*`PG_BUS_AW-1:0] s_req_addr,
    input  wire [              NUM_CLIENTS-1:0] s_req_write,
    input  wire [NUM_CLIENTS*`PG_BUS_LEN_W-1:0] s_req_len,
    input  wire [              NUM_CLIENTS-1:0] s_req_last,
    input  wire [   NUM_CLIENTS*`PG_BUS_DW-1:0] s_req_wdata,
    input  wire [   NUM_CLIENTS*`PG_BUS_SW-1:0] s_req_wstrb,
    input  wire [              NUM_CLIENTS-1:0] s_req_host,
    output wire [              NUM_CLIENTS-1:0] s_rsp_valid,
    input  wire [              NUM_CLIENTS-1:0] s_rsp_ready,
    output wire [   NUM_CLIENTS*`PG_BUS_DW-1:0] s_rsp_rdata,
    output wire [            NUM_CLIENTS*2-1:0] s_rsp_err,
    output wire [              NUM_CLIENTS-1:0] s_rsp_last,

    output wire                     m_req_valid,
    input  wire                     m_req_ready,
    output wire [   `PG_BUS_AW-1:0] m_req_addr,
    output wire                     m_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_req_len,
    output wire                     m_req_last,
    output wire [   `PG_BUS_DW-1:0] m_req_wdata,
    output wire [   `PG_BUS_SW-1:0] m_req_wstrb,
    output wire                     m_req_host,
    input  wire                     m_rsp_valid,
    output wire                     m_rsp_ready,
    input  wire [   `PG_BUS_DW-1:0] m_rsp_rdata,
    input  wire [              1:0] m_rsp_err,
    input  wire                     m_rsp_last,

    input  wire axi_wait,
    output wire progress
);

  localparam AW = `PG_BUS_AW;
  localparam DW = `PG_BUS_DW;
  localparam SW = `PG_BUS_SW;
  localparam LW = `PG_BUS_LEN_W;
  localparam COUNT_W = 5;

  reg     [NUM_CLIENTS-1:0] grant_reg;
  reg     [    COUNT_W-1:0] outstanding_reg;
  reg                       burst_open_reg;
  reg                       stalled_reg;
  reg                       progress_reg;
  reg                       served_reg;
  reg                       sel_valid;

  // next client in round-robin order after the granted one
  reg     [NUM_CLIENTS-1:0] next_grant;
  integer                   step;
  integer                   client;

  wire    [NUM_CLIENTS-1:0] others = s_req_valid & ~grant_reg;

  always @(*) begin
    next_grant = grant_reg;
    for (step = NUM_CLIENTS - 1; step >= 1; step = step - 1) begin
      for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
        if (grant_reg[client] && others[(client+step)%NUM_CLIENTS]) begin
          next_grant = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << ((client + step) % NUM_CLIENTS);
        end
      end
    end
  end

  // The grant moves only with no burst open, nothing outstanding and no
  // request left waiting, so every response belongs to the granted client.
  // A client that requests keeps the grant for at least one request.
  wire idle = (outstanding_reg == {COUNT_W{1'b0}}) && !burst_open_reg && !stalled_reg;
  wire switch = idle && (|others) && (!sel_valid || served_reg);

  // granted client
  reg [AW-1:0] sel_addr;
  reg sel_write;
  reg [LW-1:0] sel_len;
  reg sel_last;
  reg [DW-1:0] sel_wdata;
  reg [SW-1:0] sel_wstrb;
  reg sel_rsp_ready;

  always @(*) begin
    sel_valid = 1'b0;
    sel_addr = {AW{1'b0}};
    sel_write = 1'b0;
    sel_len = {LW{1'b0}};
    sel_last = 1'b0;
    sel_wdata = {DW{1'b0}};
    sel_wstrb = {SW{1'b0}};
    sel_rsp_ready = 1'b0;
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      if (grant_reg[client]) begin
        sel_valid = s_req_valid[client];
        sel_addr = s_req_addr[client*AW+:AW];
        sel_write = s_req_write[client];
        sel_len = s_req_len[client*LW+:LW];
        sel_last = s_req_last[client];
        sel_wdata = s_req_wdata[client*DW+:DW];
        sel_wstrb = s_req_wstrb[client*SW+:SW];
        sel_rsp_ready = s_rsp_ready[client];
      end
    end
  end

  wire req_fire = m_req_valid && m_req_ready;
  wire req_done = req_fire && (!m_req_write || m_req_last);
  wire rsp_fire = m_rsp_valid && m_rsp_ready;
  wire rsp_done = rsp_fire && m_rsp_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg       <= {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1};
      outstanding_reg <= {COUNT_W{1'b0}};
      burst_open_reg  <= 1'b0;
      stalled_reg     <= 1'b0;
      progress_reg    <= 1'b0;
      served_reg      <= 1'b0;
    end else begin
      if (switch) begin
        grant_reg  <= next_grant;
        served_reg <= 1'b0;
      end else if (req_done) begin
        served_reg <= 1'b1;
      end
      if (req_done && !rsp_done) begin
        outstanding_reg <= outstanding_reg + 1'b1;
      end else if (rsp_done && !req_done) begin
        outstanding_reg <= outstanding_reg - 1'b1;
      end
      if (req_fire && m_req_write) begin
        burst_open_reg <= !m_req_last;
      end
      stalled_reg  <= m_req_valid && !m_req_ready;
      progress_reg <= req_fire || rsp_fire || axi_wait;
    end
  end

  // the granted client's request is held back in the cycle the grant moves
  assign m_req_valid = sel_valid && !switch;
  assign m_req_addr = sel_addr;
  assign m_req_write = sel_write;
  assign m_req_len = sel_len;
  assign m_req_last = sel_last;
  assign m_req_wdata = sel_wdata;
  assign m_req_wstrb = sel_wstrb;
  assign m_rsp_ready = sel_rsp_ready;

  // host rights go with the granted client's requests only
  assign m_req_host = |(grant_reg & s_req_host);

  assign s_req_ready = grant_reg & {NUM_CLIENTS{m_req_ready && !switch}};
  assign s_rsp_valid = grant_reg & {NUM_CLIENTS{m_rsp_valid}};
  assign s_rsp_rdata = {NUM_CLIENTS{m_rsp_rdata}};
  assign s_rsp_err = {NUM_CLIENTS{m_rsp_err}};
  assign s_rsp_last = {NUM_CLIENTS{m_rsp_last}};
  assign progress = progress_reg;

endmodule
