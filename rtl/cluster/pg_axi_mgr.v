`include "pg_defs.vh"

module pg_axi_mgr #(
    parameter NUM_CORES = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_req_valid,
    output wire                     s_req_ready,
    input  wire [   `PG_BUS_AW-1:0] s_req_addr,
    input  wire                     s_req_write,
    input  wire [`PG_BUS_LEN_W-1:0] s_req_len,
    input  wire                     s_req_last,
    input  wire [   `PG_BUS_DW-1:0] s_req_wdata,
    input  wire [   `PG_BUS_SW-1:0] s_req_wstrb,
    output wire                     s_rsp_valid,
    input  wire                     s_rsp_ready,
    output wire [   `PG_BUS_DW-1:0] s_rsp_rdata,
    output wire [            2-1:0] s_rsp_err,
    output wire                     s_rsp_last,
    input  wire [ `PG_AXI_ID_W-1:0] s_req_id,
    output wire [ `PG_AXI_ID_W-1:0] s_rsp_id,
    output wire [ `PG_AXI_ID_W-1:0] m_axi_awid,
    output wire [             31:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [   `PG_AXI_DW-1:0] m_axi_wdata,
    output wire [   `PG_AXI_SW-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [ `PG_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    output wire [ `PG_AXI_ID_W-1:0] m_axi_arid,
    output wire [             31:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [ `PG_AXI_ID_W-1:0] m_axi_rid,
    input  wire [   `PG_AXI_DW-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,
    output wire [    NUM_CORES-1:0] repair_wait
);

  localparam ID_W = `PG_AXI_ID_W;
  localparam REQ_W = `PG_BUS_AW + `PG_BUS_LEN_W + `PG_BUS_DW + `PG_BUS_SW + 2 + ID_W;
  localparam RSP_W = `PG_BUS_DW + 3 + ID_W;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] MAX_OUTSTANDING = 3'd4;
  localparam [2:0] SIZE_16_BYTES = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;

  // request slice
  wire head_valid;
  wire head_pop;
  wire [`PG_BUS_AW-1:0] head_addr;
  wire head_write;
  wire [`PG_BUS_LEN_W-1:0] head_len;
  wire head_last;
  wire [`PG_BUS_DW-1:0] head_wdata;
  wire [`PG_BUS_SW-1:0] head_wstrb;
  wire [ID_W-1:0] head_id;

  pg_bus_slice #(
      .WIDTH(REQ_W)
  ) u_req_slice (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_req_valid),
      .s_ready(s_req_ready),
      .s_data({s_req_addr, s_req_write, s_req_len, s_req_last, s_req_wdata, s_req_wstrb, s_req_id}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data({head_addr, head_write, head_len, head_last, head_wdata, head_wstrb, head_id})
  );

  // channel registers
  reg aw_valid_reg;
  reg [ID_W-1:0] aw_id_reg;
  reg [`PG_BUS_AW-1:0] aw_addr_reg;
  reg [`PG_BUS_LEN_W-1:0] aw_len_reg;
  reg w_valid_reg;
  reg [`PG_AXI_DW-1:0] w_data_reg;
  reg [`PG_AXI_SW-1:0] w_strb_reg;
  reg w_last_reg;
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [`PG_BUS_AW-1:0] ar_addr_reg;
  reg [`PG_BUS_LEN_W-1:0] ar_len_reg;
  reg burst_open_reg;
  reg [COUNT_W-1:0] read_count_reg;
  reg [COUNT_W-1:0] write_count_reg;

  wire aw_free = ~aw_valid_reg | m_axi_awready;
  wire w_free = ~w_valid_reg | m_axi_wready;
  wire ar_free = ~ar_valid_reg | m_axi_arready;

  wire take_read = head_valid & ~head_write & ar_free & (read_count_reg != MAX_OUTSTANDING);
  wire take_first = head_valid & head_write & ~burst_open_reg & aw_free & w_free &
      (write_count_reg != MAX_OUTSTANDING);
  wire take_next = head_valid & head_write & burst_open_reg & w_free;
  wire take_beat = take_first | take_next;

  assign head_pop = take_read | take_beat;

  // response channels enter through slices, so rready and bready are registers
  wire r_valid;
  wire r_take;
  wire [ID_W-1:0] r_id;
  wire [`PG_AXI_DW-1:0] r_data;
  wire [1:0] r_resp;
  wire r_last;
  wire b_valid;
  wire b_take;
  wire [ID_W-1:0] b_id;
  wire [1:0] b_resp;

  pg_bus_slice #(
      .WIDTH(ID_W + `PG_AXI_DW + 3)
  ) u_r_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_rvalid),
      .s_ready(m_axi_rready),
      .s_data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .m_valid(r_valid),
      .m_ready(r_take),
      .m_data ({r_id, r_data, r_resp, r_last})
  );

  pg_bus_slice #(
      .WIDTH(ID_W + 2)
  ) u_b_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_bvalid),
      .s_ready(m_axi_bready),
      .s_data ({m_axi_bid, m_axi_bresp}),
      .m_valid(b_valid),
      .m_ready(b_take),
      .m_data ({b_id, b_resp})
  );

  wire read_done = m_axi_rvalid & m_axi_rready & m_axi_rlast;
  wire write_done = m_axi_bvalid & m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg    <= 1'b0;
      w_valid_reg     <= 1'b0;
      ar_valid_reg    <= 1'b0;
      burst_open_reg  <= 1'b0;
      read_count_reg  <= {COUNT_W{1'b0}};
      write_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (take_first) begin
        aw_valid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      if (take_beat) begin
        w_valid_reg    <= 1'b1;
        burst_open_reg <= ~head_last;
      end else if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
      if (take_read) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      if (take_read && !read_done) begin
        read_count_reg <= read_count_reg + 1'b1;
      end else if (read_done && !take_read) begin
        read_count_reg <= read_count_reg - 1'b1;
      end
      if (take_first && !write_done) begin
        write_count_reg <= write_count_reg + 1'b1;
      end else if (write_done && !take_first) begin
        write_count_reg <= write_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      aw_id_reg   <= head_id;
      aw_addr_reg <= head_addr;
      aw_len_reg  <= head_len;
    end
    if (take_beat) begin
      w_data_reg <= head_wdata;
      w_strb_reg <= head_wstrb;
      w_last_reg <= head_last;
    end
    if (take_read) begin
      ar_id_reg   <= head_id;
      ar_addr_reg <= head_addr;
      ar_len_reg  <= head_len;
    end
  end

  // repair ports held by the subordinate's ready, one cycle late
  localparam [ID_W-1:0] REPAIR_ID = `PG_AXI_REPAIR_ID;

  reg [NUM_CORES-1:0] repair_wait_reg;
  integer core;

  wire read_held = ar_valid_reg & ~m_axi_arready;
  wire write_held = (aw_valid_reg & ~m_axi_awready) | (w_valid_reg & ~m_axi_wready);

  always @(posedge clk) begin
    if (!rst_n) begin
      repair_wait_reg <= {NUM_CORES{1'b0}};
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        repair_wait_reg[core] <= (read_held && (ar_id_reg == REPAIR_ID + core[ID_W-1:0])) ||
            (write_held && (aw_id_reg == REPAIR_ID + core[ID_W-1:0]));
      end
    end
  end

  assign repair_wait = repair_wait_reg;

  // response merge, alternating between R and B when both wait
  reg prefer_b_reg;

  wire rsp_ready;
  wire pick_b = b_valid & (prefer_b_reg | ~r_valid);
  wire pick_r = r_valid & ~pick_b;
  wire merge_valid = r_valid | b_valid;

  // EXOKAY cannot answer a normal access and is read as OKAY
  wire [1:0] r_code = {r_resp[1], r_resp[1] & r_resp[0]};
  wire [1:0] b_code = {b_resp[1], b_resp[1] & b_resp[0]};

  wire [RSP_W-1:0] merge_payload = pick_b ? {{`PG_BUS_DW{1'b0}}, b_code, 1'b1, b_id} : {r_data, r_code, r_last, r_id};

  assign r_take = pick_r & rsp_ready;
  assign b_take = pick_b & rsp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_b_reg <= 1'b0;
    end else if (merge_valid && rsp_ready) begin
      prefer_b_reg <= pick_r;
    end
  end

  pg_bus_slice #(
      .WIDTH(RSP_W)
  ) u_rsp_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(merge_valid),
      .s_ready(rsp_ready),
      .s_data (merge_payload),
      .m_valid(s_rsp_valid),
      .m_ready(s_rsp_ready),
      .m_data ({s_rsp_rdata, s_rsp_err, s_rsp_last, s_rsp_id})
  );

  // write address and data
  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = {4'b0000, aw_len_reg};
  assign m_axi_awsize  = SIZE_16_BYTES;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0000;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_wdata   = w_data_reg;
  assign m_axi_wstrb   = w_strb_reg;
  assign m_axi_wlast   = w_last_reg;
  assign m_axi_wvalid  = w_valid_reg;

  // read address
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = {4'b0000, ar_len_reg};
  assign m_axi_arsize  = SIZE_16_BYTES;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0000;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = ar_valid_reg;

endmodule
