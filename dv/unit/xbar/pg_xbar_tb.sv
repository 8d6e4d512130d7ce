`include "pg_defs.vh"

// The models update shared scoreboard state with blocking assignments from
// several clocked blocks, and leave the AXI attributes to the checker.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

module pg_xbar_tb;
  import pg_xbar_tb_pkg::*;

  parameter int NUM_CORES = 4;
  parameter int REQUESTS = 300;

  localparam int NumPorts = 2 * NUM_CORES + 2;
  localparam int AxiPort = 2 * NUM_CORES;
  localparam int NumIds = 32;
  localparam int ModelDepth = 4;
  localparam int PhaseTimeout = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [23:0] remap_core;
  logic [3:0] remap_tasks;
  fw_context_t fw_context;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // crossbar ports
  wire [NumPorts-1:0] s_req_valid;
  wire [NumPorts-1:0] s_req_ready;
  wire [NumPorts*32-1:0] s_req_addr;
  wire [NumPorts-1:0] s_req_write;
  wire [NumPorts*4-1:0] s_req_len;
  wire [NumPorts-1:0] s_req_last;
  wire [NumPorts*128-1:0] s_req_wdata;
  wire [NumPorts*16-1:0] s_req_wstrb;
  wire [NumPorts-1:0] s_rsp_valid;
  wire [NumPorts-1:0] s_rsp_ready;
  wire [NumPorts*128-1:0] s_rsp_rdata;
  wire [NumPorts*2-1:0] s_rsp_err;
  wire [NumPorts-1:0] s_rsp_last;
  wire [NumPorts-1:0] m_req_valid;
  wire [NumPorts-1:0] m_req_ready;
  wire [NumPorts*32-1:0] m_req_addr;
  wire [NumPorts-1:0] m_req_write;
  wire [NumPorts*4-1:0] m_req_len;
  wire [NumPorts-1:0] m_req_last;
  wire [NumPorts*128-1:0] m_req_wdata;
  wire [NumPorts*16-1:0] m_req_wstrb;
  wire [NumPorts-1:0] m_rsp_valid;
  wire [NumPorts-1:0] m_rsp_ready;
  wire [NumPorts*128-1:0] m_rsp_rdata;
  wire [NumPorts*2-1:0] m_rsp_err;
  wire [NumPorts-1:0] m_rsp_last;
  wire [NumPorts*5-1:0] m_req_id;
  wire [4:0] axi_rsp_id;
  wire [NumPorts-1:0] fw_refused;
  wire [31:0] fw_address;
  wire [4:0] fw_initiator;

  pg_xbar #(
      .NUM_CORES(NUM_CORES)
  ) u_xbar (
      .clk         (clk),
      .rst_n       (rst_n),
      .remap_core  (remap_core),
      .remap_tasks (remap_tasks),
      .boot_running(fw_context.boot_running),
      .core_halted (fw_context.halted[NUM_CORES-1:0]),
      .rights_local(fw_context.local_rights[NUM_CORES-1:0]),
      .rights_own_ptcm(fw_context.own_ptcm[NUM_CORES-1:0]),
      .rights_master(fw_context.master[NUM_CORES-1:0]),
      .rights_host (fw_context.host_rights[NUM_CORES-1:0]),
      .fw_refused  (fw_refused),
      .fw_address  (fw_address),
      .fw_initiator(fw_initiator),
      .s_req_valid (s_req_valid),
      .s_req_ready (s_req_ready),
      .s_req_addr  (s_req_addr),
      .s_req_write (s_req_write),
      .s_req_len   (s_req_len),
      .s_req_last  (s_req_last),
      .s_req_wdata (s_req_wdata),
      .s_req_wstrb (s_req_wstrb),
      .s_rsp_valid (s_rsp_valid),
      .s_rsp_ready (s_rsp_ready),
      .s_rsp_rdata (s_rsp_rdata),
      .s_rsp_err   (s_rsp_err),
      .s_rsp_last  (s_rsp_last),
      .m_req_valid (m_req_valid),
      .m_req_ready (m_req_ready),
      .m_req_addr  (m_req_addr),
      .m_req_write (m_req_write),
      .m_req_len   (m_req_len),
      .m_req_last  (m_req_last),
      .m_req_wdata (m_req_wdata),
      .m_req_wstrb (m_req_wstrb),
      .m_rsp_valid (m_rsp_valid),
      .m_rsp_ready (m_rsp_ready),
      .m_rsp_rdata (m_rsp_rdata),
      .m_rsp_err   (m_rsp_err),
      .m_rsp_last  (m_rsp_last),
      .m_req_id    (m_req_id),
      .m_axi_rsp_id(axi_rsp_id)
  );

  // AXI manager on the AXI target port
  wire [4:0] axi_awid;
  wire [31:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awlock;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire axi_awvalid;
  logic axi_awready;
  wire [127:0] axi_wdata;
  wire [15:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  logic axi_wready;
  logic [4:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  wire axi_bready;
  wire [4:0] axi_arid;
  wire [31:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arlock;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire axi_arvalid;
  logic axi_arready;
  logic [4:0] axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  wire axi_rready;

  pg_axi_mgr u_axi_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (m_req_valid[AxiPort]),
      .s_req_ready  (m_req_ready[AxiPort]),
      .s_req_addr   (m_req_addr[AxiPort*32+:32]),
      .s_req_write  (m_req_write[AxiPort]),
      .s_req_len    (m_req_len[AxiPort*4+:4]),
      .s_req_last   (m_req_last[AxiPort]),
      .s_req_wdata  (m_req_wdata[AxiPort*128+:128]),
      .s_req_wstrb  (m_req_wstrb[AxiPort*16+:16]),
      .s_rsp_valid  (m_rsp_valid[AxiPort]),
      .s_rsp_ready  (m_rsp_ready[AxiPort]),
      .s_rsp_rdata  (m_rsp_rdata[AxiPort*128+:128]),
      .s_rsp_err    (m_rsp_err[AxiPort*2+:2]),
      .s_rsp_last   (m_rsp_last[AxiPort]),
      .s_req_id     (m_req_id[AxiPort*5+:5]),
      .s_rsp_id     (axi_rsp_id),
      .m_axi_awid   (axi_awid),
      .m_axi_awaddr (axi_awaddr),
      .m_axi_awlen  (axi_awlen),
      .m_axi_awsize (axi_awsize),
      .m_axi_awburst(axi_awburst),
      .m_axi_awlock (axi_awlock),
      .m_axi_awcache(axi_awcache),
      .m_axi_awprot (axi_awprot),
      .m_axi_awvalid(axi_awvalid),
      .m_axi_awready(axi_awready),
      .m_axi_wdata  (axi_wdata),
      .m_axi_wstrb  (axi_wstrb),
      .m_axi_wlast  (axi_wlast),
      .m_axi_wvalid (axi_wvalid),
      .m_axi_wready (axi_wready),
      .m_axi_bid    (axi_bid),
      .m_axi_bresp  (axi_bresp),
      .m_axi_bvalid (axi_bvalid),
      .m_axi_bready (axi_bready),
      .m_axi_arid   (axi_arid),
      .m_axi_araddr (axi_araddr),
      .m_axi_arlen  (axi_arlen),
      .m_axi_arsize (axi_arsize),
      .m_axi_arburst(axi_arburst),
      .m_axi_arlock (axi_arlock),
      .m_axi_arcache(axi_arcache),
      .m_axi_arprot (axi_arprot),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(axi_arready),
      .m_axi_rid    (axi_rid),
      .m_axi_rdata  (axi_rdata),
      .m_axi_rresp  (axi_rresp),
      .m_axi_rlast  (axi_rlast),
      .m_axi_rvalid (axi_rvalid),
      .m_axi_rready (axi_rready)
  );

  // traffic knobs, in percent per cycle
  int valid_pct = 100;
  int rsp_ready_pct = 100;
  int target_ready_pct = 100;
  int target_rsp_pct = 100;
  int target_delay_max = 0;
  int axi_ready_pct = 100;
  int axi_rsp_pct = 100;

  // directed streams replace random addresses while stream_on is set
  logic stream_on = 1'b0;
  logic fw_focus = 1'b0;
  logic stream_write = 1'b0;
  logic [31:0] stream_base[NumPorts];
  int stream_count[NumPorts];

  int budget[NumPorts];
  logic arm_first[NumPorts];
  int errors = 0;

  // statistics
  int requests_issued = 0;
  int decode_errors = 0;
  int target_requests[NumPorts];
  int beats_checked = 0;
  int error_codes_seen[4];
  int refusals_expected = 0;
  int refusals_logged = 0;
  logic [31:0] refused_q[NumPorts][$];

  // scoreboard
  req_beat_t drive_q[NumPorts][$];
  rsp_beat_t expect_rsp_q[NumPorts][$];
  req_beat_t expect_req_q[NumPorts][NumPorts][$];
  axi_addr_t expect_ar_q[NumIds][$];
  axi_addr_t expect_aw_q[NumIds][$];
  req_beat_t expect_w_q[NumIds][$];

  function automatic logic [31:0] random_address();
    int kind;
    int index;
    logic [31:0] offset;
    kind = $urandom_range(99);
    index = $urandom_range(NUM_CORES);
    // firewall phases aim at the guarded regions
    if (fw_focus) kind = $urandom_range(1) ? 54 + $urandom_range(9) : $urandom_range(53);
    offset = ($urandom_range(7) == 0) ?
        32'h1_0000 + ($urandom & 32'h000E_FFFF) : ($urandom & 32'hFFFF);
    if (kind < 12) return $urandom & 32'hFFFF;
    // some data TCM accesses near the defect record at 0xFF00
    if (kind < 3) return 32'hFE00 + ($urandom & 32'h01FF);
    if (kind < 30) return 32'h1000_0000 + (index << 20) + (($urandom_range(5) == 0) ? 32'hFE00 +
        ($urandom & 32'h01FF) : offset);
    if (kind < 42) return 32'h1800_0000 + ($urandom_range(9) << 20) + offset;
    if (kind < 54) begin
      offset = ($urandom_range(7) == 0) ?
          32'h8000 + ($urandom & 32'h000F_7FFF) : ($urandom & 32'h7FFF);
      return 32'h2000_0000 + (index << 20) + offset;
    end
    if (kind < 64) begin
      if ($urandom_range(7) == 0) return 32'h3001_0000 + ($urandom & 32'h0FFE_FFFF);
      // most register accesses go where the firewall has rules
      case ($urandom_range(8))
        0: return 32'h3000_0000 + ($urandom & 32'h003F);
        1: return 32'h3000_0100 + ($urandom & 32'h013F);
        2: return 32'h3000_0400 + ($urandom & 32'h01FF);
        3: return 32'h3000_0800 + ($urandom & 32'h00FF);
        4: return 32'h3000_1000 + ($urandom_range(NUM_CORES) << 8) + ($urandom & 32'h007F);
        5: return 32'h3000_1040 + ($urandom_range(NUM_CORES) << 8) + ($urandom & 32'h002F);
        6: return 32'h3000_1000 + ($urandom & 32'h0FFF);
        7: return 32'h3000_1000 + ($urandom_range(15) << 8) + ($urandom_range(2) << 4);
        default: return 32'h3000_0000 + ($urandom & 32'hFFFF);
      endcase
    end
    if (kind < 90) return 32'h4000_0000 + $urandom_range(32'hBFFF_FFFF);
    case ($urandom_range(
        3
    ))
      0: return 32'h0001_0000 + $urandom_range(32'h0FFE_FFFF);
      1: return 32'h2800_0000 + $urandom_range(32'h07FF_FFFF);
      2: return 32'h1000_0000 + ((NUM_CORES + $urandom_range(120)) << 20) + ($urandom & 32'hFFFF);
      default: return 32'h3001_0000 + $urandom_range(32'h0FFE_FFFF);
    endcase
  endfunction

  // Records a request of one initiator and everything the crossbar and its
  // targets must do with it.
  function automatic void push_request(int port, logic [31:0] addr, logic write, logic [3:0] len);
    logic [31:0] line;
    logic [1:0] code;
    int target;
    int id;
    req_beat_t beat;
    req_beat_t beats[$];
    rsp_beat_t rsp;
    logic refused;

    target = reference_target(NUM_CORES, port, addr, remap_core, remap_tasks);
    id = id_of_initiator(NUM_CORES, port);

    // request beats, as driven
    for (int index = 0; index <= (write ? int'(len) : 0); index++) begin
      line = {addr[31:4], 4'h0} + 32'(16 * index);
      beat.addr = (index == 0) ? addr : line;
      beat.write = write;
      beat.len = len;
      beat.last = write ? (index == int'(len)) : 1'b1;
      beat.wdata = {$urandom, $urandom, $urandom, $urandom};
      beat.wstrb = write ? 16'($urandom_range(16'hFFFF, 1)) : 16'h0000;
      beats.push_back(beat);
    end

    // a refused write reaches no target and is answered DECERR by the crossbar
    refused = reference_refused(NUM_CORES, port, addr, write, len, beats[0].wstrb, target, fw_context);
    if (refused) begin
      refusals_expected++;
      refused_q[port].push_back(addr);
      target = -1;
    end

    code = (target < 0) ? RspDecerr : error_pattern(addr);
    requests_issued++;
    if (target < 0 && !refused) decode_errors++;
    else if (target >= 0) target_requests[target]++;
    error_codes_seen[code]++;

    // as expected at the target
    foreach (beats[index]) begin
      drive_q[port].push_back(beats[index]);
      if (target == AxiPort) begin
        if (write) expect_w_q[id].push_back(beats[index]);
      end else if (target >= 0) begin
        expect_req_q[target][port].push_back(beats[index]);
      end
    end
    if (target == AxiPort) begin
      if (write) expect_aw_q[id].push_back('{addr: addr, len: len});
      else expect_ar_q[id].push_back('{addr: addr, len: len});
    end

    // responses in order
    for (int index = 0; index <= (write ? 0 : int'(len)); index++) begin
      line = {addr[31:4], 4'h0} + 32'(16 * index);
      rsp.rdata = read_pattern(target, line);
      rsp.err = code;
      rsp.last = write || index == int'(len);
      rsp.check_data = !write && target >= 0;
      expect_rsp_q[port].push_back(rsp);
    end
  endfunction

  function automatic void generate_request(int port);
    logic [31:0] addr;
    logic [3:0] len;
    logic write;
    int page_beat;
    if (stream_on) begin
      addr  = stream_base[port] + 32'((stream_count[port] % 16) * 256);
      len   = 4'hF;
      write = stream_write;
      stream_count[port]++;
    end else begin
      addr = random_address();
      if (fw_focus) len = ($urandom_range(9) < 7) ? 4'h0 : 4'($urandom_range(15));
      else len = ($urandom_range(2) == 0) ? 4'h0 : 4'($urandom_range(15));
      // short bursts over the fault-map words
      if (fw_focus && addr[31:12] == 20'h3000_1 && $urandom_range(1) == 1) len = 4'($urandom_range(3));
      write = $urandom_range(1) == 1;
      page_beat = int'(addr[11:4]);
      if (page_beat + int'(len) > 255) addr[11:4] = 8'(255 - int'(len));
      if (len != 0) addr[3:0] = 4'h0;
    end
    push_request(port, addr, write, len);
  endfunction

  // initiators
  genvar port;
  generate
    for (port = 0; port < NumPorts; port++) begin : g_initiator
      logic valid_q;
      logic rsp_ready_q;
      req_beat_t beat_q;

      assign s_req_valid[port] = valid_q;
      assign s_req_addr[port*32+:32] = beat_q.addr;
      assign s_req_write[port] = beat_q.write;
      assign s_req_len[port*4+:4] = beat_q.len;
      assign s_req_last[port] = beat_q.last;
      assign s_req_wdata[port*128+:128] = beat_q.wdata;
      assign s_req_wstrb[port*16+:16] = beat_q.wstrb;
      assign s_rsp_ready[port] = rsp_ready_q;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          rsp_ready_q <= 1'b0;
          if (arm_first[port]) begin
            arm_first[port] = 1'b0;
            generate_request(port);
            valid_q <= 1'b1;
            beat_q  <= drive_q[port][0];
          end
        end else begin
          if (valid_q && s_req_ready[port]) void'(drive_q[port].pop_front());
          if (!valid_q || s_req_ready[port]) begin
            if (drive_q[port].size() == 0 && budget[port] > 0) begin
              budget[port]--;
              generate_request(port);
            end
            if (drive_q[port].size() != 0 && $urandom_range(99) < valid_pct) begin
              valid_q <= 1'b1;
              beat_q  <= drive_q[port][0];
            end else begin
              valid_q <= 1'b0;
            end
          end

          if (s_rsp_valid[port] && rsp_ready_q) begin
            check_response(port);
          end
          rsp_ready_q <= ($urandom_range(99) < rsp_ready_pct);
        end
      end
    end
  endgenerate

  // refusal log: every refused request once, in order per initiator, the
  // lowest-numbered initiator of a cycle on the address and ID outputs
  always @(posedge clk) begin
    if (rst_n) begin
      logic lowest_seen;
      lowest_seen = 1'b0;
      for (int index = 0; index < NumPorts; index++) begin
        if (fw_refused[index]) begin
          refusals_logged++;
          if (refused_q[index].size() == 0) begin
            $error("initiator %0d: refusal logged for no refused request", index);
            errors++;
          end else begin
            logic [31:0] expected;
            expected = refused_q[index].pop_front();
            if (!lowest_seen && (fw_address != expected ||
                                 int'(fw_initiator) != id_of_initiator(NUM_CORES, index))) begin
              $error("refusal log: address %h initiator %0d, expected %h and %0d", fw_address,
                     fw_initiator, expected, id_of_initiator(NUM_CORES, index));
              errors++;
            end
          end
          lowest_seen = 1'b1;
        end
      end
    end
  end

  function automatic void check_response(int initiator);
    rsp_beat_t expected;
    logic [127:0] rdata;
    logic [1:0] err;
    rdata = s_rsp_rdata[initiator*128+:128];
    err   = s_rsp_err[initiator*2+:2];
    if (expect_rsp_q[initiator].size() == 0) begin
      $error("initiator %0d: response with none owed", initiator);
      errors++;
      return;
    end
    expected = expect_rsp_q[initiator].pop_front();
    beats_checked++;
    if (err != expected.err || s_rsp_last[initiator] != expected.last ||
        (expected.check_data && rdata != expected.rdata)) begin
      $error("initiator %0d: response err %b last %b data %h, expected err %b last %b data %h",
             initiator, err, s_rsp_last[initiator], rdata, expected.err, expected.last,
             expected.rdata);
      errors++;
    end
  endfunction

  function automatic void compare_beat(string where, req_beat_t seen, req_beat_t expected);
    logic mismatch;
    mismatch = seen.addr != expected.addr || seen.write != expected.write || seen.len != expected.len ||
        seen.last != expected.last;
    if (expected.write)
      mismatch = mismatch || seen.wdata != expected.wdata || seen.wstrb != expected.wstrb;
    if (mismatch) begin
      $error("%s: beat addr %h write %b len %0d last %b, expected addr %h write %b len %0d last %b",
             where, seen.addr, seen.write, seen.len, seen.last, expected.addr, expected.write,
             expected.len, expected.last);
      errors++;
    end
  endfunction

  // ordinary targets: in-order responders
  generate
    for (port = 0; port < NumPorts; port++) begin : g_target
      if (port != AxiPort) begin : g_model
        job_t job_q[$];
        logic ready_q;
        logic rsp_valid_q;
        logic [127:0] rsp_rdata_q;
        logic [1:0] rsp_err_q;
        logic rsp_last_q;
        logic burst_open;
        logic [31:0] burst_addr;
        int rsp_beat;

        assign m_req_ready[port] = ready_q;
        assign m_rsp_valid[port] = rsp_valid_q;
        assign m_rsp_rdata[port*128+:128] = rsp_rdata_q;
        assign m_rsp_err[port*2+:2] = rsp_err_q;
        assign m_rsp_last[port] = rsp_last_q;

        always @(posedge clk) begin
          req_beat_t seen;
          int src;
          logic sent;
          if (!rst_n) begin
            job_q.delete();
            ready_q <= 1'b0;
            rsp_valid_q <= 1'b0;
            burst_open = 1'b0;
            rsp_beat   = 0;
          end else begin
            if (m_req_valid[port] && ready_q) begin
              seen.addr = m_req_addr[port*32+:32];
              seen.write = m_req_write[port];
              seen.len = m_req_len[port*4+:4];
              seen.last = m_req_last[port];
              seen.wdata = m_req_wdata[port*128+:128];
              seen.wstrb = m_req_wstrb[port*16+:16];
              src = initiator_of_id(NUM_CORES, int'(m_req_id[port*5+:5]));
              if (src < 0 || expect_req_q[port][src].size() == 0) begin
                $error("target %0d: unexpected request from id %0d addr %h", port,
                       m_req_id[port*5+:5], seen.addr);
                errors++;
              end else begin
                compare_beat($sformatf("target %0d from %0d", port, src), seen,
                             expect_req_q[port][src].pop_front());
              end
              if (!burst_open) burst_addr = seen.addr;
              burst_open = seen.write && !seen.last;
              if (!burst_open) begin
                job_q.push_back('{addr: burst_addr, write: seen.write, len: seen.len,
                                due: cycle + $urandom_range(target_delay_max)});
              end
            end
            ready_q <= (job_q.size() < ModelDepth) && ($urandom_range(99) < target_ready_pct);

            sent = rsp_valid_q && m_rsp_ready[port];
            if (sent) begin
              if (rsp_last_q) begin
                void'(job_q.pop_front());
                rsp_beat = 0;
              end else begin
                rsp_beat++;
              end
            end
            if (!rsp_valid_q || sent) begin
              if (job_q.size() != 0 && int'(job_q[0].due) <= cycle && $urandom_range(
                      99
                  ) < target_rsp_pct) begin
                rsp_valid_q <= 1'b1;
                rsp_rdata_q <= read_pattern(port, {job_q[0].addr[31:4], 4'h0} + 32'(16 * rsp_beat));
                rsp_err_q <= error_pattern(job_q[0].addr);
                rsp_last_q <= job_q[0].write || rsp_beat == int'(job_q[0].len);
              end else begin
                rsp_valid_q <= 1'b0;
              end
            end
          end
        end
      end
    end
  endgenerate

  // AXI subordinate: reorders across IDs, interleaves read beats, answers
  // with the error pattern of the burst address
  typedef struct packed {
    logic [4:0]  id;
    logic [31:0] addr;
    logic [3:0]  len;
  } aw_t;

  axi_addr_t read_job_q[NumIds][$];
  int read_beat[NumIds];
  logic [1:0] write_rsp_q[NumIds][$];
  aw_t aw_q[$];
  req_beat_t w_beat_q[$];
  int w_bursts = 0;

  function automatic int pick_id(logic reads);
    int candidates[$];
    for (int id = 0; id < NumIds; id++) begin
      if (reads ? read_job_q[id].size() != 0 : write_rsp_q[id].size() != 0)
        candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    int id;
    aw_t address;
    axi_addr_t expected;
    req_beat_t beat;
    if (!rst_n) begin
      for (int index = 0; index < NumIds; index++) begin
        read_job_q[index].delete();
        write_rsp_q[index].delete();
        read_beat[index] = 0;
      end
      aw_q.delete();
      w_beat_q.delete();
      w_bursts = 0;
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_bvalid  <= 1'b0;
    end else begin
      // read address
      if (axi_arvalid && axi_arready) begin
        if (expect_ar_q[axi_arid].size() == 0) begin
          $error("axi: unexpected AR id %0d addr %h", axi_arid, axi_araddr);
          errors++;
        end else begin
          expected = expect_ar_q[axi_arid].pop_front();
          if (expected.addr != axi_araddr || {4'h0, expected.len} != axi_arlen) begin
            $error("axi: AR id %0d addr %h len %0d, expected addr %h len %0d", axi_arid,
                   axi_araddr, axi_arlen, expected.addr, expected.len);
            errors++;
          end
        end
        read_job_q[axi_arid].push_back('{addr: axi_araddr, len: axi_arlen[3:0]});
      end
      axi_arready <= ($urandom_range(99) < axi_ready_pct);

      // read data
      if (axi_rvalid && axi_rready) begin
        if (axi_rlast) begin
          void'(read_job_q[axi_rid].pop_front());
          read_beat[axi_rid] = 0;
        end else begin
          read_beat[axi_rid]++;
        end
      end
      if (!axi_rvalid || axi_rready) begin
        id = pick_id(1'b1);
        if (id >= 0 && $urandom_range(99) < axi_rsp_pct) begin
          axi_rvalid <= 1'b1;
          axi_rid <= 5'(id);
          axi_rdata <= read_pattern(
              AxiPort, {read_job_q[id][0].addr[31:4], 4'h0} + 32'(16 * read_beat[id])
          );
          axi_rresp <= error_pattern(read_job_q[id][0].addr);
          axi_rlast <= read_beat[id] == int'(read_job_q[id][0].len);
        end else begin
          axi_rvalid <= 1'b0;
        end
      end

      // write address and data, matched in order
      if (axi_awvalid && axi_awready)
        aw_q.push_back('{id: axi_awid, addr: axi_awaddr, len: axi_awlen[3:0]});
      if (axi_wvalid && axi_wready) begin
        beat.addr  = 32'h0;
        beat.write = 1'b1;
        beat.len   = 4'h0;
        beat.last  = axi_wlast;
        beat.wdata = axi_wdata;
        beat.wstrb = axi_wstrb;
        w_beat_q.push_back(beat);
        if (axi_wlast) w_bursts++;
      end
      axi_awready <= ($urandom_range(99) < axi_ready_pct);
      axi_wready  <= ($urandom_range(99) < axi_ready_pct);
      if (aw_q.size() != 0 && w_bursts != 0) begin
        address = aw_q.pop_front();
        w_bursts--;
        if (expect_aw_q[address.id].size() == 0) begin
          $error("axi: unexpected AW id %0d addr %h", address.id, address.addr);
          errors++;
        end else begin
          expected = expect_aw_q[address.id].pop_front();
          if (expected.addr != address.addr || expected.len != address.len) begin
            $error("axi: AW id %0d addr %h len %0d, expected addr %h len %0d", address.id,
                   address.addr, address.len, expected.addr, expected.len);
            errors++;
          end
        end
        for (int index = 0; index <= int'(address.len); index++) begin
          req_beat_t seen;
          req_beat_t wanted;
          seen = w_beat_q.pop_front();
          if (expect_w_q[address.id].size() == 0) begin
            $error("axi: W beat for id %0d with none expected", address.id);
            errors++;
          end else begin
            wanted = expect_w_q[address.id].pop_front();
            if (seen.wdata != wanted.wdata || seen.wstrb != wanted.wstrb || seen.last != wanted.last) begin
              $error("axi: W beat %0d of id %0d data %h strb %h last %b, expected %h %h %b", index,
                     address.id, seen.wdata, seen.wstrb, seen.last, wanted.wdata, wanted.wstrb,
                     wanted.last);
              errors++;
            end
          end
        end
        write_rsp_q[address.id].push_back(error_pattern(address.addr));
      end

      // write response
      if (axi_bvalid && axi_bready) void'(write_rsp_q[axi_bid].pop_front());
      if (!axi_bvalid || axi_bready) begin
        id = pick_id(1'b0);
        if (id >= 0 && $urandom_range(99) < axi_rsp_pct) begin
          axi_bvalid <= 1'b1;
          axi_bid <= 5'(id);
          axi_bresp <= write_rsp_q[id][0];
        end else begin
          axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // phase control
  function automatic logic drained();
    for (int index = 0; index < NumPorts; index++) begin
      if (budget[index] != 0 || drive_q[index].size() != 0 || expect_rsp_q[index].size() != 0)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void flush_expectations();
    for (int index = 0; index < NumPorts; index++) begin
      drive_q[index].delete();
      refused_q[index].delete();
      expect_rsp_q[index].delete();
      budget[index] = 0;
      for (int target = 0; target < NumPorts; target++) expect_req_q[target][index].delete();
    end
    for (int id = 0; id < NumIds; id++) begin
      expect_ar_q[id].delete();
      expect_aw_q[id].delete();
      expect_w_q[id].delete();
    end
  endfunction

  function automatic void check_leftovers(string phase);
    int left;
    left = 0;
    for (int target = 0; target < NumPorts; target++) begin
      for (int index = 0; index < NumPorts; index++) left += expect_req_q[target][index].size();
    end
    for (int id = 0; id < NumIds; id++) begin
      left += expect_ar_q[id].size() + expect_aw_q[id].size() + expect_w_q[id].size();
    end
    if (left != 0) begin
      $error("%s: %0d expected request beats never reached a target", phase, left);
      errors++;
    end
    left = 0;
    for (int index = 0; index < NumPorts; index++) left += refused_q[index].size();
    if (left != 0) begin
      $error("%s: %0d refused requests never logged", phase, left);
      errors++;
    end
  endfunction

  task automatic wait_drained(string phase);
    int start;
    start = cycle;
    while (!drained() && cycle - start < PhaseTimeout) @(posedge clk);
    if (!drained()) begin
      $error("%s: not drained after %0d cycles", phase, PhaseTimeout);
      errors++;
      flush_expectations();
    end
  endtask

  task automatic run_phase(string phase, int requests);
    int start;
    start = cycle;
    for (int index = 0; index < NumPorts; index++) budget[index] = requests;
    @(posedge clk);
    wait_drained(phase);
    repeat (4) @(posedge clk);
    check_leftovers(phase);
    $display("phase %s done in %0d cycles, errors so far %0d", phase, cycle - start, errors);
  endtask

  task automatic set_pace(int initiator_pct, int target_pct, int delay);
    valid_pct = initiator_pct;
    rsp_ready_pct = initiator_pct;
    target_ready_pct = target_pct;
    target_rsp_pct = target_pct;
    target_delay_max = delay;
    axi_ready_pct = target_pct;
    axi_rsp_pct = target_pct;
  endtask

  task automatic random_remap();
    for (int index = 0; index < 8; index++) remap_core[3*index+:3] = 3'($urandom_range(7));
    remap_tasks = 4'($urandom_range(15));
  endtask

  // changed only between phases, with nothing in flight
  task automatic random_context(logic boot_running);
    fw_context.boot_running = boot_running;
    fw_context.halted = 8'($urandom);
    fw_context.local_rights = 8'($urandom);
    fw_context.own_ptcm = 8'($urandom);
    fw_context.master = 8'($urandom) & 8'($urandom);
    fw_context.host_rights = 8'($urandom);
    $display("firewall context: boot %0b halted %h local %h own %h master %h host %h", fw_context.boot_running,
             fw_context.halted, fw_context.local_rights, fw_context.own_ptcm, fw_context.master,
             fw_context.host_rights);
  endtask

  task automatic open_context();
    fw_context = '{boot_running: 1'b0, halted: 8'hFF, local_rights: 8'h00, own_ptcm: 8'h00,
                   master: 8'h00, host_rights: 8'hFF};
  endtask

  task automatic reset_cycles(int cycles, logic first_access);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    flush_expectations();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    for (int index = 0; index < NumPorts; index++) arm_first[index] = first_access;
    // the drivers raise valid at this edge, so it is high in the first
    // cycle out of reset
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // latency of one isolated read, and streaming rates
  task automatic measure(output int forward, output int backward);
    int accept_cycle;
    int target_cycle;
    int return_cycle;
    int deliver_cycle;
    set_pace(100, 100, 0);
    stream_on = 1'b0;
    push_request(0, 32'h1000_0000 + 32'((1 % NUM_CORES) << 20), 1'b0, 4'h0);
    accept_cycle  = -1;
    target_cycle  = -1;
    return_cycle  = -1;
    deliver_cycle = -1;
    while (deliver_cycle < 0) begin
      @(negedge clk);
      if (s_req_valid[0] && s_req_ready[0]) accept_cycle = cycle;
      if (m_req_valid[1%NUM_CORES] && m_req_ready[1%NUM_CORES]) target_cycle = cycle;
      if (m_rsp_valid[1%NUM_CORES] && m_rsp_ready[1%NUM_CORES]) return_cycle = cycle;
      if (s_rsp_valid[0] && s_rsp_ready[0]) deliver_cycle = cycle;
    end
    forward  = target_cycle - accept_cycle;
    backward = deliver_cycle - return_cycle;
  endtask

  // The remap entry of task 0 changes after the first beat of a burst to
  // the task window. Every beat must still reach the core that the first
  // beat decoded to.
  task automatic remap_mid_burst();
    logic [2:0] saved;
    set_pace(100, 100, 0);
    saved = remap_core[2:0];
    remap_tasks = 4'(NUM_CORES);
    push_request(0, 32'h1800_0000, 1'b1, 4'h3);
    @(negedge clk);
    while (!(s_req_valid[0] && s_req_ready[0])) @(negedge clk);
    @(negedge clk);
    remap_core[2:0] = 3'((int'(saved) + 1) % NUM_CORES);
    wait_drained("remap-mid-burst");
    remap_core[2:0] = saved;
    repeat (4) @(posedge clk);
    check_leftovers("remap-mid-burst");
    $display("directed remap-mid-burst done, errors so far %0d", errors);
  endtask

  task automatic stream(string name, logic write, logic all_ports, output real rate);
    int first;
    int beats;
    set_pace(100, 100, 0);
    stream_on = 1'b1;
    stream_write = write;
    beats = 0;
    for (int index = 0; index < NumPorts; index++) begin
      stream_count[index] = 0;
      // each initiator to a target of its own where all ports run
      if (index < NUM_CORES) stream_base[index] = 32'h0000_0000;
      else if (index < 2 * NUM_CORES)
        stream_base[index] = 32'h2000_0000 + 32'((index - NUM_CORES) << 20);
      else if (index == AxiPort) stream_base[index] = 32'h4000_0000;
      else stream_base[index] = 32'h3000_0000;
      budget[index] = (all_ports || index == 0) ? 16 : 0;
    end
    first = cycle;
    while (!drained() && cycle - first < PhaseTimeout) begin
      @(negedge clk);
      for (int index = 0; index < NumPorts; index++) begin
        if (write ? (s_req_valid[index] && s_req_ready[index]) : (s_rsp_valid[index] && s_rsp_ready[index]))
          beats++;
      end
    end
    rate = real'(beats) / real'(cycle - first);
    stream_on = 1'b0;
    if (!drained()) begin
      $error("%s: not drained after %0d cycles", name, PhaseTimeout);
      errors++;
      flush_expectations();
    end
    check_leftovers(name);
    $display("stream %s: %0d beats in %0d cycles, %0.2f beats per cycle", name, beats,
             cycle - first, rate);
  endtask

  initial begin
    int  forward;
    int  backward;
    real rate;
    int  seed;
    for (int index = 0; index < NumPorts; index++) begin
      budget[index] = 0;
      arm_first[index] = 1'b0;
      target_requests[index] = 0;
      stream_count[index] = 0;
    end
    for (int index = 0; index < 4; index++) error_codes_seen[index] = 0;
    for (int index = 0; index < 8; index++) remap_core[3*index+:3] = 3'(index);
    remap_tasks = 4'(NUM_CORES);
    open_context();
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    measure(forward, backward);
    $display("latency: request %0d cycles from initiator to target, response %0d cycles back",
             forward, backward);
    remap_mid_burst();
    stream("write-one", 1'b1, 1'b0, rate);
    stream("read-one", 1'b0, 1'b0, rate);
    stream("write-all", 1'b1, 1'b1, rate);
    stream("read-all", 1'b0, 1'b1, rate);

    set_pace(100, 100, 0);
    run_phase("full-rate", REQUESTS / 2);
    set_pace(70, 60, 6);
    run_phase("random", REQUESTS);
    for (int round = 0; round < 4; round++) begin
      random_remap();
      random_context(1'($urandom));
      set_pace(80, 50, 3);
      run_phase($sformatf("remap-%0d", round), REQUESTS / 3);
    end
    fw_focus = 1'b1;
    for (int round = 0; round < 8; round++) begin
      random_context(round[0]);
      set_pace(80, 50, 3);
      run_phase($sformatf("firewall-%0d", round), REQUESTS);
    end
    fw_focus = 1'b0;
    open_context();
    for (int index = 0; index < 8; index++) remap_core[3*index+:3] = 3'(index);
    remap_tasks = 4'(NUM_CORES);
    set_pace(90, 15, 10);
    run_phase("slow-target", REQUESTS / 3);

    for (int round = 0; round < 3; round++) begin
      set_pace(80, 60, 4);
      for (int index = 0; index < NumPorts; index++) budget[index] = REQUESTS;
      repeat ($urandom_range(600, 150)) @(posedge clk);
      reset_cycles($urandom_range(4, 1), 1'b1);
      run_phase($sformatf("after-reset-%0d", round), REQUESTS / 4);
    end

    $display("requests %0d, decode errors %0d, response beats checked %0d", requests_issued,
             decode_errors, beats_checked);
    for (int index = 0; index < NumPorts; index++)
    $display("target %0d requests %0d", index, target_requests[index]);
    $display("codes generated: okay %0d slverr %0d decerr %0d", error_codes_seen[0],
             error_codes_seen[2], error_codes_seen[3]);
    $display("refusals expected %0d, logged %0d", refusals_expected, refusals_logged);
    if (refusals_expected == 0) begin
      $error("no write was refused, so the firewall went unchecked");
      errors++;
    end
    // Checker failures are reported by the simulator and set its exit code.
    if (errors == 0) $display("scoreboard clean, NUM_CORES=%0d", NUM_CORES);
    else $fatal(1, "scoreboard found %0d errors, NUM_CORES=%0d", errors, NUM_CORES);
    $finish;
  end

endmodule
