`include "pg_defs.vh"

module pg_xbar_target #(
    parameter NUM_CORES = 4,
    parameter INDEX = 0,
    parameter ROUTE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [(2*NUM_CORES+2)-1:0] req_valid,
    input wire [(2*NUM_CORES+2)-1:0] req_new_ok,
    input wire [(2*NUM_CORES+2)-1:0] req_cont,
    input wire [(2*NUM_CORES+2)*(`PG_BUS_AW+`PG_BUS_LEN_W+`PG_BUS_DW+`PG_BUS_SW+2)-1:0] req_payload,
    output wire [(2*NUM_CORES+2)-1:0] grant,
    output wire m_req_valid,
    input wire m_req_ready,
    output wire [`PG_BUS_AW-1:0] m_req_addr,
    output wire m_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_req_len,
    output wire m_req_last,
    output wire [`PG_BUS_DW-1:0] m_req_wdata,
    output wire [`PG_BUS_SW-1:0] m_req_wstrb,
    output wire [`PG_AXI_ID_W-1:0] m_req_id,
    input wire m_rsp_valid,
    output wire m_rsp_ready,
    input wire [`PG_BUS_DW-1:0] m_rsp_rdata,
    input wire [1:0] m_rsp_err,
    input wire m_rsp_last,
    /* verilator lint_off UNUSEDSIGNAL */
    // read only where INDEX is the AXI manager, which answers out of order
    input wire [`PG_AXI_ID_W-1:0] m_rsp_id,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [(2*NUM_CORES+2)-1:0] rsp_hit,
    output wire [`PG_BUS_DW+3-1:0] rsp_payload,
    input wire [(2*NUM_CORES+2)-1:0] init_rsp_ready
);

  localparam NUM_INIT = 2 * NUM_CORES + 2;
  localparam INIT_W = $clog2(NUM_INIT);
  localparam IS_AXI = (INDEX == 2 * NUM_CORES);
  localparam REQ_W = `PG_BUS_AW + `PG_BUS_LEN_W + `PG_BUS_DW + `PG_BUS_SW + 2;
  localparam RSP_W = `PG_BUS_DW + 3;
  localparam ID_W = `PG_AXI_ID_W;
  localparam [ID_W-1:0] REPAIR_ID_BASE = 8;
  localparam [ID_W-1:0] HOST_ID = 16;
  localparam [ID_W-1:0] DEBUG_ID = 17;
  localparam [ID_W-1:0] CORE_COUNT_ID = NUM_CORES[ID_W-1:0];

  function [ID_W-1:0] initiator_id;
    input integer port;
    begin
      if (port < NUM_CORES) begin
        initiator_id = port[ID_W-1:0];
      end else if (port < 2 * NUM_CORES) begin
        initiator_id = REPAIR_ID_BASE + port[ID_W-1:0] - CORE_COUNT_ID;
      end else if (port == 2 * NUM_CORES) begin
        initiator_id = HOST_ID;
      end else begin
        initiator_id = DEBUG_ID;
      end
    end
  endfunction

  // arbitration
  reg lock_reg;
  reg [NUM_INIT-1:0] lock_owner_reg;

  wire out_ready;
  wire route_room;
  wire [NUM_INIT-1:0] candidate = req_valid & {NUM_INIT{out_ready}} &
      (lock_reg ? (lock_owner_reg & req_cont) : (req_new_ok & {NUM_INIT{route_room}}));

  pg_xbar_arbiter #(
      .NUM_REQ(NUM_INIT)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(candidate),
      .advance(~lock_reg),
      .grant  (grant)
  );

  wire granted = |candidate;

  reg [REQ_W-1:0] grant_payload;
  reg [ID_W-1:0] grant_id;
  reg [INIT_W-1:0] grant_index;
  integer initiator;

  always @(*) begin
    grant_payload = {REQ_W{1'b0}};
    grant_id = {ID_W{1'b0}};
    grant_index = {INIT_W{1'b0}};
    for (initiator = 0; initiator < NUM_INIT; initiator = initiator + 1) begin
      grant_payload = grant_payload | ({REQ_W{grant[initiator]}} & req_payload[initiator*REQ_W+:REQ_W]);
      grant_id = grant_id | ({ID_W{grant[initiator]}} & initiator_id(initiator));
      grant_index = grant_index | ({INIT_W{grant[initiator]}} & initiator[INIT_W-1:0]);
    end
  end

  wire grant_write = grant_payload[REQ_W-1-`PG_BUS_AW];
  wire grant_last = grant_payload[`PG_BUS_DW+`PG_BUS_SW];

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg       <= 1'b0;
      lock_owner_reg <= {NUM_INIT{1'b0}};
    end else if (granted) begin
      lock_reg <= grant_write & ~grant_last;
      if (!lock_reg) begin
        lock_owner_reg <= grant;
      end
    end
  end

  // request slice
  pg_bus_slice #(
      .WIDTH(REQ_W + ID_W)
  ) u_req_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(granted),
      .s_ready(out_ready),
      .s_data ({grant_payload, grant_id}),
      .m_valid(m_req_valid),
      .m_ready(m_req_ready),
      .m_data ({m_req_addr, m_req_write, m_req_len, m_req_last, m_req_wdata, m_req_wstrb, m_req_id})
  );

  // response slice and routing
  wire rsp_valid;
  wire [RSP_W-1:0] rsp_data;
  wire [INIT_W-1:0] dest_index;
  wire dest_ok;
  wire rsp_take;

  generate
    if (IS_AXI) begin : g_id_route
      localparam HOST_PORT = 2 * NUM_CORES;
      localparam DEBUG_PORT = 2 * NUM_CORES + 1;
      localparam [INIT_W-1:0] REPAIR_BASE = NUM_CORES[INIT_W-1:0];
      localparam [INIT_W-1:0] HOST_INDEX = HOST_PORT[INIT_W-1:0];
      localparam [INIT_W-1:0] DEBUG_INDEX = DEBUG_PORT[INIT_W-1:0];

      reg [INIT_W-1:0] id_index;
      reg id_ok;

      always @(*) begin
        id_index = {INIT_W{1'b0}};
        id_ok = 1'b0;
        if (m_rsp_id < REPAIR_ID_BASE) begin
          id_index = m_rsp_id[INIT_W-1:0];
          id_ok = (m_rsp_id < CORE_COUNT_ID);
        end else if (m_rsp_id < HOST_ID) begin
          id_index = REPAIR_BASE + m_rsp_id[INIT_W-1:0] - REPAIR_ID_BASE[INIT_W-1:0];
          id_ok = ((m_rsp_id - REPAIR_ID_BASE) < CORE_COUNT_ID);
        end else if (m_rsp_id == HOST_ID) begin
          id_index = HOST_INDEX;
          id_ok = 1'b1;
        end else if (m_rsp_id == DEBUG_ID) begin
          id_index = DEBUG_INDEX;
          id_ok = 1'b1;
        end
      end

      pg_bus_slice #(
          .WIDTH(RSP_W + INIT_W + 1)
      ) u_rsp_slice (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(m_rsp_valid),
          .s_ready(m_rsp_ready),
          .s_data ({m_rsp_rdata, m_rsp_err, m_rsp_last, id_index, id_ok}),
          .m_valid(rsp_valid),
          .m_ready(rsp_take),
          .m_data ({rsp_data, dest_index, dest_ok})
      );

      assign route_room = 1'b1;
    end else begin : g_fifo_route
      wire route_valid;

      pg_bus_slice #(
          .WIDTH(RSP_W)
      ) u_rsp_slice (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(m_rsp_valid),
          .s_ready(m_rsp_ready),
          .s_data ({m_rsp_rdata, m_rsp_err, m_rsp_last}),
          .m_valid(rsp_valid),
          .m_ready(rsp_take),
          .m_data (rsp_data)
      );

      // initiator of every request still owed a response, oldest first
      pg_fifo #(
          .WIDTH(INIT_W),
          .DEPTH(ROUTE_DEPTH)
      ) u_route_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(granted & ~lock_reg),
          .s_ready(route_room),
          .s_data (grant_index),
          .m_valid(route_valid),
          .m_ready(rsp_take & rsp_data[0]),
          .m_data (dest_index)
      );

      assign dest_ok = route_valid;
    end
  endgenerate

  wire [NUM_INIT-1:0] dest_onehot = {{(NUM_INIT - 1) {1'b0}}, dest_ok} << dest_index;

  assign rsp_hit = {NUM_INIT{rsp_valid}} & dest_onehot;
  assign rsp_take = rsp_valid & (|(dest_onehot & init_rsp_ready));
  assign rsp_payload = rsp_data;

endmodule
