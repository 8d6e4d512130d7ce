`include "pg_defs.vh"

module pg_host (
    input wire clk,
    input wire rst_n,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [31:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    input wire [15:0] win_base,

    input  wire                     fetch_req_valid,
    output wire                     fetch_req_ready,
    input  wire [   `PG_BUS_AW-1:0] fetch_req_addr,
    input  wire [`PG_BUS_LEN_W-1:0] fetch_req_len,
    output wire                     fetch_rsp_valid,
    output wire [   `PG_BUS_DW-1:0] fetch_rsp_rdata,
    output wire [              1:0] fetch_rsp_err,
    output wire                     fetch_rsp_last,

    output wire        host_req_valid,
    input  wire        host_req_ready,
    output wire [15:0] host_req_addr,
    output wire        host_req_write,
    output wire [31:0] host_req_wdata,
    output wire [ 3:0] host_req_wstrb,
    input  wire        host_rsp_valid,
    input  wire [31:0] host_rsp_rdata,
    input  wire [ 1:0] host_rsp_err,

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

  localparam [15:0] REGION_REGS = 16'h0000;
  localparam [15:0] REGION_WINDOW = 16'h0001;

  localparam ENGINE_W = 3;
  localparam [ENGINE_W-1:0] E_IDLE = 3'd0;
  localparam [ENGINE_W-1:0] E_REGS_REQ = 3'd1;
  localparam [ENGINE_W-1:0] E_REGS_WAIT = 3'd2;
  localparam [ENGINE_W-1:0] E_BUS_REQ = 3'd3;
  localparam [ENGINE_W-1:0] E_BUS_WAIT = 3'd4;
  localparam [ENGINE_W-1:0] E_FETCH_REQ = 3'd5;
  localparam [ENGINE_W-1:0] E_FETCH_WAIT = 3'd6;

  // write address and data
  reg                      awready_reg;
  reg                      aw_held_reg;
  reg  [             31:0] aw_addr_reg;
  reg                      wready_reg;
  reg                      w_held_reg;
  reg  [             31:0] w_data_reg;
  reg  [              3:0] w_strb_reg;
  reg                      write_started_reg;
  reg                      bvalid_reg;
  reg  [              1:0] bresp_reg;

  // read address and data
  reg                      arready_reg;
  reg                      ar_held_reg;
  reg  [             31:0] ar_addr_reg;
  reg                      read_started_reg;
  reg                      rvalid_reg;
  reg  [             31:0] rdata_reg;
  reg  [              1:0] rresp_reg;

  // access engine
  reg  [     ENGINE_W-1:0] engine_reg;
  reg                      active_reg;
  reg                      engine_write_reg;
  reg  [              1:0] engine_lane_reg;
  reg                      host_req_valid_reg;
  reg  [             15:0] host_req_addr_reg;
  reg                      host_req_write_reg;
  reg  [             31:0] host_req_wdata_reg;
  reg  [              3:0] host_req_wstrb_reg;
  reg                      bus_req_valid_reg;
  reg  [   `PG_BUS_AW-1:0] bus_req_addr_reg;
  reg                      bus_req_write_reg;
  reg  [`PG_BUS_LEN_W-1:0] bus_req_len_reg;
  reg  [   `PG_BUS_DW-1:0] bus_req_wdata_reg;
  reg  [   `PG_BUS_SW-1:0] bus_req_wstrb_reg;

  wire                     aw_fire;
  wire                     w_fire;
  wire                     b_fire;
  wire                     ar_fire;
  wire                     r_fire;
  wire                     write_waiting;
  wire                     read_waiting;
  wire                     take_fetch;
  wire                     take_write;
  wire                     take_read;
  wire                     take_any;
  wire [             31:0] take_addr;
  wire [             15:0] take_region;
  wire                     take_regs;
  wire                     take_window;
  wire                     take_decerr;
  wire                     regs_done;
  wire                     bus_done;
  wire                     finish_any;
  reg  [              1:0] first_byte;
  wire [             31:0] finish_rdata;
  wire [              1:0] finish_resp;
  wire                     unused_inputs;

  assign aw_fire = s_axil_awvalid && awready_reg;
  assign w_fire  = s_axil_wvalid && wready_reg;
  assign b_fire  = bvalid_reg && s_axil_bready;
  assign ar_fire = s_axil_arvalid && arready_reg;
  assign r_fire  = rvalid_reg && s_axil_rready;

  // a held channel stays closed until its response has been taken
  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg <= 1'b0;
      aw_held_reg <= 1'b0;
      wready_reg  <= 1'b0;
      w_held_reg  <= 1'b0;
      arready_reg <= 1'b0;
      ar_held_reg <= 1'b0;
    end else begin
      awready_reg <= !(aw_fire || (aw_held_reg && !b_fire));
      wready_reg  <= !(w_fire || (w_held_reg && !b_fire));
      arready_reg <= !(ar_fire || (ar_held_reg && !r_fire));

      if (aw_fire) begin
        aw_held_reg <= 1'b1;
      end else if (b_fire) begin
        aw_held_reg <= 1'b0;
      end

      if (w_fire) begin
        w_held_reg <= 1'b1;
      end else if (b_fire) begin
        w_held_reg <= 1'b0;
      end

      if (ar_fire) begin
        ar_held_reg <= 1'b1;
      end else if (r_fire) begin
        ar_held_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_reg <= s_axil_araddr;
    end
  end

  // the table fetch goes first, then a write ahead of a read accepted with it
  assign write_waiting = aw_held_reg && w_held_reg && !write_started_reg;
  assign read_waiting = ar_held_reg && !read_started_reg;
  assign take_fetch = fetch_req_ready && fetch_req_valid;
  assign take_write = (engine_reg == E_IDLE) && !fetch_req_valid && write_waiting;
  assign take_read = (engine_reg == E_IDLE) && !fetch_req_valid && read_waiting && !write_waiting;
  assign take_any = take_write || take_read;
  assign take_addr = take_write ? aw_addr_reg : ar_addr_reg;
  assign take_region = take_addr[31:16];
  assign take_regs = take_any && (take_region == REGION_REGS);
  assign take_window = take_any && (take_region == REGION_WINDOW);
  assign take_decerr = take_any && !take_regs && !take_window;

  assign regs_done = (engine_reg == E_REGS_WAIT) && host_rsp_valid;
  assign bus_done = (engine_reg == E_BUS_WAIT) && m_rsp_valid;
  assign finish_any = regs_done || bus_done;
  assign finish_rdata = regs_done ? host_rsp_rdata : m_rsp_rdata[32*engine_lane_reg+:32];
  assign finish_resp = regs_done ? host_rsp_err : m_rsp_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_reg         <= E_IDLE;
      active_reg         <= 1'b0;
      engine_write_reg   <= 1'b0;
      engine_lane_reg    <= 2'd0;
      host_req_valid_reg <= 1'b0;
      bus_req_valid_reg  <= 1'b0;
    end else begin
      active_reg <= 1'b1;
      case (engine_reg)
        E_IDLE: begin
          if (take_any) begin
            engine_write_reg <= take_write;
            engine_lane_reg  <= take_addr[3:2];
          end
          if (take_fetch) begin
            engine_reg        <= E_FETCH_REQ;
            bus_req_valid_reg <= 1'b1;
          end else if (take_regs) begin
            engine_reg         <= E_REGS_REQ;
            host_req_valid_reg <= 1'b1;
          end else if (take_window) begin
            engine_reg        <= E_BUS_REQ;
            bus_req_valid_reg <= 1'b1;
          end
        end
        E_REGS_REQ: begin
          if (host_req_ready) begin
            engine_reg         <= E_REGS_WAIT;
            host_req_valid_reg <= 1'b0;
          end
        end
        E_REGS_WAIT: begin
          if (host_rsp_valid) begin
            engine_reg <= E_IDLE;
          end
        end
        E_BUS_REQ: begin
          if (m_req_ready) begin
            engine_reg        <= E_BUS_WAIT;
            bus_req_valid_reg <= 1'b0;
          end
        end
        E_BUS_WAIT: begin
          if (m_rsp_valid) begin
            engine_reg <= E_IDLE;
          end
        end
        E_FETCH_REQ: begin
          if (m_req_ready) begin
            engine_reg        <= E_FETCH_WAIT;
            bus_req_valid_reg <= 1'b0;
          end
        end
        E_FETCH_WAIT: begin
          if (m_rsp_valid && m_rsp_last) begin
            engine_reg <= E_IDLE;
          end
        end
        default: begin
          engine_reg <= E_IDLE;
        end
      endcase
    end
  end

  // a narrow write names its first written byte
  always @(*) begin
    casez (w_strb_reg)
      4'b???1: first_byte = 2'd0;
      4'b??10: first_byte = 2'd1;
      4'b?100: first_byte = 2'd2;
      4'b1000: first_byte = 2'd3;
      default: first_byte = 2'd0;
    endcase
  end

  // request payloads
  always @(posedge clk) begin
    if (take_fetch) begin
      bus_req_addr_reg  <= fetch_req_addr;
      bus_req_write_reg <= 1'b0;
      bus_req_len_reg   <= fetch_req_len;
      bus_req_wstrb_reg <= {`PG_BUS_SW{1'b0}};
    end else if (take_any) begin
      host_req_addr_reg <= take_addr[15:0];
      host_req_write_reg <= take_write;
      host_req_wdata_reg <= w_data_reg;
      host_req_wstrb_reg <= take_write ? w_strb_reg : 4'd0;
      bus_req_addr_reg <= {win_base, take_addr[15:2], take_write ? first_byte : 2'b00};
      bus_req_write_reg <= take_write;
      bus_req_len_reg <= {`PG_BUS_LEN_W{1'b0}};
      bus_req_wdata_reg <= {4{w_data_reg}};
      bus_req_wstrb_reg  <= take_write ? ({12'd0, w_strb_reg} << (4 * take_addr[3:2])) :
          {`PG_BUS_SW{1'b0}};
    end
  end

  // responses
  always @(posedge clk) begin
    if (!rst_n) begin
      write_started_reg <= 1'b0;
      read_started_reg  <= 1'b0;
      bvalid_reg        <= 1'b0;
      bresp_reg         <= `PG_RSP_OKAY;
      rvalid_reg        <= 1'b0;
      rresp_reg         <= `PG_RSP_OKAY;
    end else begin
      if (take_write) begin
        write_started_reg <= 1'b1;
      end else if (b_fire) begin
        write_started_reg <= 1'b0;
      end

      if (take_read) begin
        read_started_reg <= 1'b1;
      end else if (r_fire) begin
        read_started_reg <= 1'b0;
      end

      if (take_write && take_decerr) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= `PG_RSP_DECERR;
      end else if (finish_any && engine_write_reg) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= finish_resp;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end

      if (take_read && take_decerr) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= `PG_RSP_DECERR;
      end else if (finish_any && !engine_write_reg) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= finish_resp;
      end else if (r_fire) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
    end else if (take_read && take_decerr) begin
      rdata_reg <= 32'd0;
    end else if (finish_any && !engine_write_reg) begin
      rdata_reg <= finish_rdata;
    end
  end

  // protection bits are ignored
  assign unused_inputs   = ^{s_axil_awprot, s_axil_arprot};

  assign s_axil_awready  = awready_reg;
  assign s_axil_wready   = wready_reg;
  assign s_axil_bvalid   = bvalid_reg;
  assign s_axil_bresp    = bresp_reg;
  assign s_axil_arready  = arready_reg;
  assign s_axil_rvalid   = rvalid_reg;
  assign s_axil_rdata    = rdata_reg;
  assign s_axil_rresp    = rresp_reg;

  assign host_req_valid  = host_req_valid_reg;
  assign host_req_addr   = host_req_addr_reg;
  assign host_req_write  = host_req_write_reg;
  assign host_req_wdata  = host_req_wdata_reg;
  assign host_req_wstrb  = host_req_wstrb_reg;

  assign m_req_valid     = bus_req_valid_reg;
  assign m_req_addr      = bus_req_addr_reg;
  assign m_req_write     = bus_req_write_reg;
  assign m_req_len       = bus_req_len_reg;
  assign m_req_last      = 1'b1;
  assign m_req_wdata     = bus_req_wdata_reg;
  assign m_req_wstrb     = bus_req_wstrb_reg;
  assign m_rsp_ready     = (engine_reg == E_BUS_WAIT) || (engine_reg == E_FETCH_WAIT);

  assign fetch_req_ready = active_reg && (engine_reg == E_IDLE);
  assign fetch_rsp_valid = (engine_reg == E_FETCH_WAIT) && m_rsp_valid;
  assign fetch_rsp_rdata = m_rsp_rdata;
  assign fetch_rsp_err   = m_rsp_err;
  assign fetch_rsp_last  = m_rsp_last;

endmodule
