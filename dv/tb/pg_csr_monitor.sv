`include "pg_defs.vh"

module pg_csr_monitor #(
    parameter int NUM_CORES = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [           (2*NUM_CORES+2)-1:0] s_req_valid,
    input logic [           (2*NUM_CORES+2)-1:0] s_req_ready,
    input logic [(2*NUM_CORES+2)*`PG_BUS_AW-1:0] s_req_addr,
    input logic [           (2*NUM_CORES+2)-1:0] s_req_write,
    input logic [           (2*NUM_CORES+2)-1:0] s_req_last,
    input logic [           (2*NUM_CORES+2)-1:0] s_rsp_valid,
    input logic [           (2*NUM_CORES+2)-1:0] s_rsp_ready,
    input logic [(2*NUM_CORES+2)*`PG_BUS_DW-1:0] s_rsp_rdata,
    input logic [         (2*NUM_CORES+2)*2-1:0] s_rsp_err,
    input logic [           (2*NUM_CORES+2)-1:0] s_rsp_last
);
  import pg_tb_pkg::*;

  localparam int NumPorts = 2 * NUM_CORES + 2;
  localparam int DebugPort = 2 * NUM_CORES + 1;

  typedef struct {
    bit [31:0] addr;
    bit write;
    longint unsigned issued;
  } open_t;

  open_t open_requests[NumPorts][$];
  bit waiting[NumPorts];
  longint unsigned first_valid[NumPorts];

  function automatic bit watched(int port);
    return port < NUM_CORES || port == DebugPort;
  endfunction

  // the load-store ports and the debug module send single beats, so each response closes the
  // oldest request of its port
  always @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (rst_n !== 1'b1) begin
        open_requests[port].delete();
        waiting[port] = 1'b0;
      end else if (watched(port)) begin
        if (s_rsp_valid[port] === 1'b1 && s_rsp_ready[port] === 1'b1) begin
          if (open_requests[port].size() == 0) begin
            fail($sformatf("csr monitor: response on initiator port %0d with no request open", port));
          end else begin
            open_t request;
            request = open_requests[port].pop_front();
            if (request.addr[31:16] == `PG_ADDR_CSR_BASE >> 16) begin
              bus_access_t access;
              access.initiator = port;
              access.addr = request.addr;
              access.write = request.write;
              access.rdata = s_rsp_rdata[port*`PG_BUS_DW+32*request.addr[3:2]+:32];
              access.err = s_rsp_err[2*port+:2];
              access.issued = request.issued;
              access.answered = cycle;
              observed_csr_accesses.push_back(access);
            end
          end
        end
        if (s_req_valid[port] === 1'b1) begin
          if (!waiting[port]) first_valid[port] = cycle;
          waiting[port] = 1'b1;
          if (s_req_ready[port] === 1'b1) begin
            open_t request;
            require(s_req_last[port] === 1'b1,
                    $sformatf("csr monitor: initiator port %0d sent a burst of more than one beat", port));
            request.addr = s_req_addr[port*`PG_BUS_AW+:`PG_BUS_AW];
            request.write = s_req_write[port];
            request.issued = first_valid[port];
            open_requests[port].push_back(request);
            waiting[port] = 1'b0;
          end
        end
      end
    end
  end

endmodule

bind pg_xbar pg_csr_monitor #(
    .NUM_CORES(NUM_CORES)
) u_pg_csr_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_addr (s_req_addr),
    .s_req_write(s_req_write),
    .s_req_last (s_req_last),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_ready(s_rsp_ready),
    .s_rsp_rdata(s_rsp_rdata),
    .s_rsp_err  (s_rsp_err),
    .s_rsp_last (s_rsp_last)
);
