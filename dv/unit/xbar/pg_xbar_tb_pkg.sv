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

  // Firewall context, as the coordinator and the cores drive it
  typedef struct packed {
    logic       boot_running;
    logic [7:0] halted;
    logic [7:0] local_rights;
    logic [7:0] own_ptcm;
    logic [7:0] master;
    logic [7:0] host_rights;
  } fw_context_t;

  typedef enum int {
    RegFree,
    RegHost,
    RegBoot,
    RegBootHalted,
    RegFmap,
    RegKey
  } reg_rule_t;

  // write rule of one register word, from the register and access-rights tables
  function automatic reg_rule_t reg_rule(logic [15:0] offset, output int core);
    core = 0;
    if (offset inside {16'h0018, 16'h001C, 16'h0028, 16'h0030, 16'h0034}) return RegBoot;
    if (offset inside {16'h0008, 16'h0010, 16'h0014, 16'h0020, 16'h003C}) return RegHost;
    if (offset >= 16'h0100 && offset < 16'h0220) return RegBoot;
    if (offset >= 16'h0400 && offset < 16'h0600) begin
      core = (offset - 16'h0400) / 64;
      case ((offset - 16'h0400) % 64)
        'h00, 'h08: return RegBoot;
        'h0C, 'h3C: return RegHost;
        default: return RegFree;
      endcase
    end
    if (offset >= 16'h0600 && offset <= 16'h0680) return RegHost;
    if (offset >= 16'h0800 && offset < 16'h0900) begin
      core = (offset - 16'h0800) / 32;
      return ((offset - 16'h0800) % 32 < 8) ? RegBoot : RegFree;
    end
    if (offset >= 16'h1000 && offset < 16'h1800) begin
      core = (offset - 16'h1000) / 256;
      case ((offset - 16'h1000) % 256) inside
        ['h00 : 'h24]: return RegFmap;
        'h44, 'h64, 'h6C: return RegBootHalted;
        'h60: return RegKey;
        'h70, 'h74: return RegHost;
        default: return RegFree;
      endcase
    end
    return RegFree;
  endfunction

  // Reference firewall: whether a write request, decoded to target, is
  // refused. A burst is refused as a whole when any beat would be.
  function automatic logic reference_refused(int num_cores, int port, logic [31:0] addr,
                                             logic write, logic [3:0] len, logic [15:0] first_strb,
                                             int target, fw_context_t context_now);
    logic lsu;
    logic repair;
    logic host_like;
    logic own_rights;
    int own;
    int core;
    logic [31:0] last_line;
    if (!write || target < 0 || target == 2 * num_cores) return 1'b0;
    lsu = port < num_cores;
    repair = port >= num_cores && port < 2 * num_cores;
    own = port % num_cores;
    host_like = (!lsu && !repair) || (repair && context_now.host_rights[own]);
    // a repair port that runs with the host's rights has none of its own
    own_rights = repair && !context_now.host_rights[own];

    // data TCMs: only the defect record at 0xFF00 is guarded
    if (target < num_cores) begin
      last_line = {16'h0, addr[15:4], 4'h0} + 32'(16 * int'(len));
      if (last_line < 32'hFF00) return 1'b0;
      return !(host_like || ((lsu || repair) && own == target));
    end

    // program TCMs and their marks
    if (target < 2 * num_cores) begin
      core = target - num_cores;
      if (host_like && context_now.halted[core] && !context_now.boot_running) return 1'b0;
      if (own_rights && own == core && context_now.own_ptcm[core]) return 1'b0;
      if (repair && context_now.master[own]) return 1'b0;
      return 1'b1;
    end

    // register block
    if (lsu) return 1'b1;
    if (len != 0) begin
      core = int'(addr[10:8]);
      if (addr[15:11] != 5'b00010 || core >= num_cores || int'(addr[7:4]) + int'(len) > 2) return 1'b1;
      return !((own_rights && own == core && context_now.local_rights[core]) ||
               (host_like && context_now.halted[core] && !context_now.boot_running));
    end
    for (int word = 0; word < 4; word++) begin
      reg_rule_t rule;
      logic allowed;
      if (first_strb[4*word+:4] == 4'h0) continue;
      rule = reg_rule({addr[15:4], 2'(word), 2'b00}, core);
      if (core >= num_cores && rule inside {RegBootHalted, RegFmap, RegKey}) rule = RegFree;
      case (rule)
        RegHost: allowed = host_like;
        RegBoot: allowed = host_like && !context_now.boot_running;
        RegBootHalted: allowed = host_like && !context_now.boot_running && context_now.halted[core];
        RegFmap:
        allowed = (own_rights && own == core && context_now.local_rights[core]) ||
            (host_like && !context_now.boot_running && context_now.halted[core]);
        RegKey: allowed = own_rights && own == core;
        default: allowed = 1'b1;
      endcase
      if (!allowed) return 1'b1;
    end
    return 1'b0;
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
