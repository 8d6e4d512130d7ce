`include "pg_defs.vh"

module pg_host_checker (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [             31:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [             31:0] s_axil_wdata,
    input logic [              3:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [             31:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [             31:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     host_req_valid,
    input logic                     host_req_ready,
    input logic [             15:0] host_req_addr,
    input logic                     host_req_write,
    input logic [             31:0] host_req_wdata,
    input logic [              3:0] host_req_wstrb,
    input logic                     host_rsp_valid,
    input logic                     m_req_valid,
    input logic                     m_req_ready,
    input logic [   `PG_BUS_AW-1:0] m_req_addr,
    input logic                     m_req_write,
    input logic [`PG_BUS_LEN_W-1:0] m_req_len,
    input logic                     m_req_last,
    input logic [   `PG_BUS_DW-1:0] m_req_wdata,
    input logic [   `PG_BUS_SW-1:0] m_req_wstrb,
    input logic                     m_rsp_valid,
    input logic                     m_rsp_ready,
    input logic                     m_rsp_last,
    input logic                     fetch_req_valid,
    input logic                     fetch_req_ready
);

  localparam logic [1:0] RespDecerr = 2'b11;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic write_unmapped;
  logic read_unmapped;
  logic regs_open;
  logic window_open;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // transactions accepted and not yet answered, from the port alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open        <= 1'b0;
      w_open         <= 1'b0;
      ar_open        <= 1'b0;
      write_unmapped <= 1'b0;
      read_unmapped  <= 1'b0;
      regs_open      <= 1'b0;
      window_open    <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_open        <= 1'b1;
        write_unmapped <= (s_axil_awaddr[31:17] != 15'd0);
      end else if (b_fire) begin
        aw_open <= 1'b0;
      end
      if (w_fire) begin
        w_open <= 1'b1;
      end else if (b_fire) begin
        w_open <= 1'b0;
      end
      if (ar_fire) begin
        ar_open       <= 1'b1;
        read_unmapped <= (s_axil_araddr[31:17] != 15'd0);
      end else if (r_fire) begin
        ar_open <= 1'b0;
      end
      if (host_req_valid && host_req_ready) begin
        regs_open <= 1'b1;
      end else if (host_rsp_valid) begin
        regs_open <= 1'b0;
      end
      if (m_req_valid && m_req_ready) begin
        window_open <= 1'b1;
      end else if (m_rsp_valid && m_rsp_ready && m_rsp_last) begin
        window_open <= 1'b0;
      end
    end
  end

  // no transfer is accepted in reset
  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !m_req_valid && !host_req_valid &&
                   !m_rsp_ready && !fetch_req_ready)
  else $error("pg_host: port active out of reset");

  // the host side keeps its requests stable
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("pg_host: host changed AW while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("pg_host: host changed W while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("pg_host: host changed AR while waiting");

  // responses hold until taken and follow their requests
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("pg_host: write response changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("pg_host: read response changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open)
  else $error("pg_host: write response before address and data");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open)
  else $error("pg_host: read response without a read");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |-> !aw_open)
  else $error("pg_host: second write address accepted while one is open");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready |-> !w_open)
  else $error("pg_host: second write data accepted while one is open");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> !ar_open)
  else $error("pg_host: second read accepted while one is open");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> (s_axil_bresp != 2'b01) && (!write_unmapped || (s_axil_bresp == RespDecerr)))
  else $error("pg_host: write response code wrong");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> (s_axil_rresp != 2'b01) &&
      (!read_unmapped || ((s_axil_rresp == RespDecerr) && (s_axil_rdata == 32'd0))))
  else $error("pg_host: read response code wrong");

  // register block and window requests
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && !host_req_ready |=> host_req_valid && $stable(
      host_req_addr
  ) && $stable(
      host_req_write
  ) && $stable(
      host_req_wdata
  ) && $stable(
      host_req_wstrb
  ))
  else $error("pg_host: register request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      m_req_addr
  ) && $stable(
      m_req_write
  ) && $stable(
      m_req_len
  ) && $stable(
      m_req_last
  ) && $stable(
      m_req_wdata
  ) && $stable(
      m_req_wstrb
  ))
  else $error("pg_host: window request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid |-> m_req_last && (!m_req_write || (m_req_len == '0)))
  else $error("pg_host: window write is not a single beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_open && window_open) && !(host_req_valid && m_req_valid))
  else $error("pg_host: two accesses in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req_valid && !fetch_req_ready |=> fetch_req_valid)
  else $error("pg_host: table fetch request withdrawn");

  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && ar_fire);
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !aw_open && !aw_fire);
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  cover property (@(posedge clk) disable iff (!rst_n) m_rsp_valid && m_rsp_ready && m_req_write);

endmodule

bind pg_host pg_host_checker u_pg_host_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .host_req_valid (host_req_valid),
    .host_req_ready (host_req_ready),
    .host_req_addr  (host_req_addr),
    .host_req_write (host_req_write),
    .host_req_wdata (host_req_wdata),
    .host_req_wstrb (host_req_wstrb),
    .host_rsp_valid (host_rsp_valid),
    .m_req_valid    (m_req_valid),
    .m_req_ready    (m_req_ready),
    .m_req_addr     (m_req_addr),
    .m_req_write    (m_req_write),
    .m_req_len      (m_req_len),
    .m_req_last     (m_req_last),
    .m_req_wdata    (m_req_wdata),
    .m_req_wstrb    (m_req_wstrb),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_ready    (m_rsp_ready),
    .m_rsp_last     (m_rsp_last),
    .fetch_req_valid(fetch_req_valid),
    .fetch_req_ready(fetch_req_ready)
);
