`timescale 1ns / 1ps

module pg_axil_host (
    input  logic        clk,
    input  logic        rst_n,

    output logic        m_axil_awvalid,
    input  logic        m_axil_awready,
    output logic [31:0] m_axil_awaddr,
    output logic [2:0]  m_axil_awprot,
    output logic        m_axil_wvalid,
    input  logic        m_axil_wready,
    output logic [31:0] m_axil_wdata,
    output logic [3:0]  m_axil_wstrb,
    input  logic        m_axil_bvalid,
    output logic        m_axil_bready,
    input  logic [1:0]  m_axil_bresp,
    output logic        m_axil_arvalid,
    input  logic        m_axil_arready,
    output logic [31:0] m_axil_araddr,
    output logic [2:0]  m_axil_arprot,
    input  logic        m_axil_rvalid,
    output logic        m_axil_rready,
    input  logic [31:0] m_axil_rdata,
    input  logic [1:0]  m_axil_rresp
);
  import pg_tb_pkg::*;

  localparam bit [1:0] RESP_ABORTED = 2'b01;

  // random wait before each valid and ready, in cycles
  int unsigned max_delay = 2;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned aborted = 0;

  bit          write_response_due = 0;
  bit          read_response_due = 0;
  int unsigned reset_edges = 0;
  bit          reset_ready_reported = 0;
  pg_rng       rng;

  initial begin
    int unsigned seed;
    int unsigned value;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed * 32'd104729 + 32'd5);
    if ($value$plusargs("AXIL_DELAY=%d", value)) max_delay = value;
    m_axil_awvalid = 1'b0;
    m_axil_awaddr = '0;
    m_axil_awprot = '0;
    m_axil_wvalid = 1'b0;
    m_axil_wdata = '0;
    m_axil_wstrb = '0;
    m_axil_bready = 1'b0;
    m_axil_arvalid = 1'b0;
    m_axil_araddr = '0;
    m_axil_arprot = '0;
    m_axil_rready = 1'b0;
  end

  typedef struct {
    bit [31:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } request_t;

  // requests wait in order and one process serves each channel pair, so a call costs
  // the caller a queue entry rather than a copy of the handshake code
  request_t    read_queue[$];
  request_t    write_queue[$];
  int unsigned reads_issued = 0;
  int unsigned writes_issued = 0;
  int unsigned reads_finished = 0;
  int unsigned writes_finished = 0;
  bit [31:0]   read_data[int unsigned];
  bit [1:0]    read_resp[int unsigned];
  bit [1:0]    write_resp[int unsigned];

  task automatic read32(input bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned ticket;
    request_t request;
    request.addr = addr;
    request.data = '0;
    request.strb = '0;
    ticket = reads_issued++;
    read_queue.push_back(request);
    wait (reads_finished > ticket);
    data = read_data[ticket];
    resp = read_resp[ticket];
    read_data.delete(ticket);
    read_resp.delete(ticket);
  endtask

  task automatic write32_strobe(input bit [31:0] addr, input bit [31:0] data, input bit [3:0] strb,
                                output bit [1:0] resp);
    int unsigned ticket;
    request_t request;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    ticket = writes_issued++;
    write_queue.push_back(request);
    wait (writes_finished > ticket);
    resp = write_resp[ticket];
    write_resp.delete(ticket);
  endtask

  task automatic write32(input bit [31:0] addr, input bit [31:0] data, output bit [1:0] resp);
    write32_strobe(addr, data, 4'hF, resp);
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // an access starts at a falling edge while rst_n is high, so a request made during reset
  // drives its valid in the first cycle after release, and a reset in mid-access drops it
  // with RESP_ABORTED
  task automatic serve_write(request_t request, output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    bit lost;
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    aw_delay = rng.below(max_delay + 1);
    w_delay = rng.below(max_delay + 1);
    b_delay = rng.below(max_delay + 1);
    aw_done = 0;
    w_done = 0;
    lost = 0;
    fork
      begin
        wait_cycles(aw_delay);
        if (rst_n === 1'b1) begin
          m_axil_awaddr <= request.addr;
          m_axil_awprot <= 3'b000;
          m_axil_awvalid <= 1'b1;
          @(posedge clk);
          while (m_axil_awready !== 1'b1 && rst_n === 1'b1) @(posedge clk);
          aw_done = (rst_n === 1'b1);
          m_axil_awvalid <= 1'b0;
        end
      end
      begin
        wait_cycles(w_delay);
        if (rst_n === 1'b1) begin
          m_axil_wdata <= request.data;
          m_axil_wstrb <= request.strb;
          m_axil_wvalid <= 1'b1;
          @(posedge clk);
          while (m_axil_wready !== 1'b1 && rst_n === 1'b1) @(posedge clk);
          w_done = (rst_n === 1'b1);
          m_axil_wvalid <= 1'b0;
        end
      end
    join
    if (aw_done && w_done) begin
      write_response_due <= 1'b1;
      wait_cycles(b_delay);
      m_axil_bready <= 1'b1;
      @(posedge clk);
      while (m_axil_bvalid !== 1'b1 && rst_n === 1'b1) @(posedge clk);
      lost = (rst_n !== 1'b1);
      resp = m_axil_bresp;
      m_axil_bready <= 1'b0;
      write_response_due <= 1'b0;
    end else begin
      lost = 1;
    end
    if (lost) begin
      resp = RESP_ABORTED;
      aborted++;
    end else begin
      writes_done++;
    end
  endtask

  task automatic serve_read(request_t request, output bit [31:0] data, output bit [1:0] resp);
    bit ar_done;
    bit lost;
    int unsigned ar_delay;
    int unsigned r_delay;
    ar_delay = rng.below(max_delay + 1);
    r_delay = rng.below(max_delay + 1);
    ar_done = 0;
    lost = 0;
    data = '0;
    wait_cycles(ar_delay);
    if (rst_n === 1'b1) begin
      m_axil_araddr <= request.addr;
      m_axil_arprot <= 3'b000;
      m_axil_arvalid <= 1'b1;
      @(posedge clk);
      while (m_axil_arready !== 1'b1 && rst_n === 1'b1) @(posedge clk);
      ar_done = (rst_n === 1'b1);
      m_axil_arvalid <= 1'b0;
    end
    if (ar_done) begin
      read_response_due <= 1'b1;
      wait_cycles(r_delay);
      m_axil_rready <= 1'b1;
      @(posedge clk);
      while (m_axil_rvalid !== 1'b1 && rst_n === 1'b1) @(posedge clk);
      lost = (rst_n !== 1'b1);
      data = m_axil_rdata;
      resp = m_axil_rresp;
      require(!$isunknown(m_axil_rdata) || lost, $sformatf("axil r: unknown data read from 0x%08h", request.addr));
      m_axil_rready <= 1'b0;
      read_response_due <= 1'b0;
    end else begin
      lost = 1;
    end
    if (lost) begin
      resp = RESP_ABORTED;
      aborted++;
    end else begin
      reads_done++;
    end
  endtask

  // Accesses outside the queued servers, for a caller that keeps the port busy: the request is
  // presented in the cycle after the call, and the response is taken in the cycle it is offered.
  // A call returns right after the edge of its response, so the next call's request follows in
  // the next cycle. Edges are counted in pg_tb_pkg::cycle, and an access that is not answered
  // within limit cycles ends with RESP_ABORTED.
  task automatic direct_read(input bit [31:0] addr, input longint unsigned limit, output bit [31:0] data,
                             output bit [1:0] resp, output longint unsigned issued,
                             output longint unsigned answered);
    m_axil_araddr <= addr;
    m_axil_arprot <= 3'b000;
    m_axil_arvalid <= 1'b1;
    m_axil_rready <= 1'b1;
    @(posedge clk);
    issued = cycle;
    data = '0;
    resp = RESP_ABORTED;
    answered = cycle;
    while (m_axil_arready !== 1'b1 && rst_n === 1'b1 && cycle - issued < limit) @(posedge clk);
    m_axil_arvalid <= 1'b0;
    if (m_axil_arready !== 1'b1 || rst_n !== 1'b1) begin
      m_axil_rready <= 1'b0;
      aborted++;
      return;
    end
    read_response_due <= 1'b1;
    @(posedge clk);
    while (m_axil_rvalid !== 1'b1 && rst_n === 1'b1 && cycle - issued < limit) @(posedge clk);
    answered = cycle;
    read_response_due <= 1'b0;
    if (m_axil_rvalid !== 1'b1 || rst_n !== 1'b1) begin
      m_axil_rready <= 1'b0;
      aborted++;
      return;
    end
    data = m_axil_rdata;
    resp = m_axil_rresp;
    reads_done++;
  endtask

  task automatic direct_write(input bit [31:0] addr, input bit [31:0] data, input bit [3:0] strb,
                              input longint unsigned limit, output bit [1:0] resp,
                              output longint unsigned issued, output longint unsigned answered);
    bit aw_done;
    bit w_done;
    m_axil_awaddr <= addr;
    m_axil_awprot <= 3'b000;
    m_axil_awvalid <= 1'b1;
    m_axil_wdata <= data;
    m_axil_wstrb <= strb;
    m_axil_wvalid <= 1'b1;
    m_axil_bready <= 1'b1;
    @(posedge clk);
    issued = cycle;
    resp = RESP_ABORTED;
    answered = cycle;
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done) && rst_n === 1'b1 && cycle - issued < limit) begin
      if (m_axil_awready === 1'b1) begin
        aw_done = 1'b1;
        m_axil_awvalid <= 1'b0;
      end
      if (m_axil_wready === 1'b1) begin
        w_done = 1'b1;
        m_axil_wvalid <= 1'b0;
      end
      if (!(aw_done && w_done)) @(posedge clk);
    end
    if (!(aw_done && w_done) || rst_n !== 1'b1) begin
      m_axil_awvalid <= 1'b0;
      m_axil_wvalid <= 1'b0;
      m_axil_bready <= 1'b0;
      aborted++;
      return;
    end
    write_response_due <= 1'b1;
    @(posedge clk);
    while (m_axil_bvalid !== 1'b1 && rst_n === 1'b1 && cycle - issued < limit) @(posedge clk);
    answered = cycle;
    write_response_due <= 1'b0;
    if (m_axil_bvalid !== 1'b1 || rst_n !== 1'b1) begin
      m_axil_bready <= 1'b0;
      aborted++;
      return;
    end
    resp = m_axil_bresp;
    writes_done++;
  endtask

  // ends a run of direct accesses
  task automatic direct_idle();
    m_axil_rready <= 1'b0;
    m_axil_bready <= 1'b0;
  endtask

  initial begin : write_server
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1 && write_queue.size() > 0) begin
        bit [1:0] resp;
        serve_write(write_queue.pop_front(), resp);
        write_resp[writes_finished] = resp;
        writes_finished++;
      end
    end
  end

  initial begin : read_server
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1 && read_queue.size() > 0) begin
        bit [31:0] data;
        bit [1:0] resp;
        serve_read(read_queue.pop_front(), data, resp);
        read_data[reads_finished] = data;
        read_resp[reads_finished] = resp;
        reads_finished++;
      end
    end
  end

  // subordinate rules
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (reset_edges > 0 && !reset_ready_reported &&
          (m_axil_awready !== 1'b0 || m_axil_wready !== 1'b0 || m_axil_arready !== 1'b0)) begin
        fail("axil: a ready is not low while rst_n is asserted");
        reset_ready_reported = 1;
      end
      reset_edges++;
    end else begin
      reset_edges = 0;
      reset_ready_reported = 0;
      if (m_axil_bvalid === 1'b1 && !write_response_due) fail("axil b: response with no write in flight");
      if (m_axil_rvalid === 1'b1 && !read_response_due) fail("axil r: response with no read in flight");
    end
  end

  a_b_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_axil_bvalid && !m_axil_bready |=> m_axil_bvalid && $stable(m_axil_bresp))
    else fail("axil b: valid dropped or response changed before ready");

  a_r_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_axil_rvalid && !m_axil_rready |=> m_axil_rvalid && $stable({m_axil_rdata, m_axil_rresp}))
    else fail("axil r: valid dropped or data changed before ready");

endmodule
