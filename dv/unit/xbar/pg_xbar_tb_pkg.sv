// the pattern functions take whole addresses and read a few bits
/* verilator lint_off UNUSEDSIGNAL */

package pg_xbar_tb_pkg;

  localparam logic [1:0] RspOkay = 2'b00;
  localparam logic [1:0] RspSlverr = 2'b10;
  localparam logic [1:0] RspDecerr = 2'b11;

  typedef struct packed {
    logic [31:0]  addr;
    logic         write;
    logic [3:0]   len;
    logic         last;
    logic [127:0] wdata;
    logic [15:0]  wstrb;
  } req_beat_t;

  typedef struct packed {
    logic [127:0] rdata;
    logic [1:0]   err;
    logic         last;
    logic         check_data;
  } rsp_beat_t;

  typedef struct packed {
    logic [31:0] addr;
    logic [3:0]  len;
  } axi_addr_t;

  typedef struct packed {
    logic [31:0] addr;
    logic        write;
    logic [3:0]  len;
    logic [31:0] due;
  } job_t;

  // AXI IDs by initiator, from the cluster interface
  function automatic int id_of_initiator(int num_cores, int port);
    if (port < num_cores) return port;
    if (port < 2 * num_cores) return 8 + port - num_cores;
    if (port == 2 * num_cores) return 16;
    return 17;
  endfunction

  function automatic int initiator_of_id(int num_cores, int id);
    for (int port = 0; port < 2 * num_cores + 2; port++) begin
      if (id_of_initiator(num_cores, port) == id) return port;
    end
    return -1;
  endfunction

  // Target models answer with data and codes that follow from the address
  // alone, so that the expected response of every request is known when it
  // is generated.
  function automatic logic [127:0] read_pattern(int target, logic [31:0] addr);
    logic [31:0] line;
    logic [31:0] tag;
    line = {addr[31:4], 4'h0};
    tag  = 32'(target) * 32'h0101_0101;
    return {line ^ 32'h5A5A_0000, ~line, line + tag, {line[15:0], line[31:16]} ^ tag};
  endfunction

  function automatic logic [1:0] error_pattern(logic [31:0] addr);
    case (addr[7:4])
      4'hA: return RspSlverr;
      4'hB: return RspDecerr;
      default: return RspOkay;
    endcase
  endfunction

  // Reference decode, written from the address map table of the cluster
  // interface. Returns the target port, or -1 for a decode error.
  function automatic int reference_target(int num_cores, int port, logic [31:0] addr,
                                          logic [23:0] remap_core, logic [3:0] remap_tasks);
    int window;
    int offset;
    int core;
    window = int'(addr[31:20]);
    offset = int'(addr[19:0]);
    if (addr < 32'h0001_0000) begin
      return (port < 2 * num_cores) ? port % num_cores : -1;
    end
    if (addr >= 32'h1000_0000 && addr < 32'h1800_0000) begin
      core = window - 'h100;
      return (core < num_cores && offset < 'h1_0000) ? core : -1;
    end
    if (addr >= 32'h1800_0000 && addr < 32'h2000_0000) begin
      int task_index;
      task_index = window - 'h180;
      if (task_index >= 8 || task_index >= int'(remap_tasks) || offset >= 'h1_0000) return -1;
      core = int'(remap_core[3*task_index+:3]);
      return (core < num_cores) ? core : -1;
    end
    if (addr >= 32'h2000_0000 && addr < 32'h3000_0000) begin
      core = window - 'h200;
      return (core < num_cores && offset < 1024 * 32) ? num_cores + core : -1;
    end
    if (addr >= 32'h3000_0000 && addr < 32'h3001_0000) return 2 * num_cores + 1;
    if (addr >= 32'h4000_0000) return 2 * num_cores;
    return -1;
  endfunction

endpackage
