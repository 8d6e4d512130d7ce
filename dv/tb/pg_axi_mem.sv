`timescale 1ns / 1ps

module pg_axi_mem #(
    parameter int NUM_CORES = 4,
    parameter int ID_W = 5
) (
    input  logic              clk,
    input  logic              rst_n,

    input  logic [ID_W-1:0]   s_axi_awid,
    input  logic [31:0]       s_axi_awaddr,
    input  logic [7:0]        s_axi_awlen,
    input  logic [2:0]        s_axi_awsize,
    input  logic [1:0]        s_axi_awburst,
    input  logic              s_axi_awlock,
    input  logic [3:0]        s_axi_awcache,
    input  logic [2:0]        s_axi_awprot,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [127:0]      s_axi_wdata,
    input  logic [15:0]       s_axi_wstrb,
    input  logic              s_axi_wlast,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [ID_W-1:0]   s_axi_bid,
    output logic [1:0]        s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    input  logic [ID_W-1:0]   s_axi_arid,
    input  logic [31:0]       s_axi_araddr,
    input  logic [7:0]        s_axi_arlen,
    input  logic [2:0]        s_axi_arsize,
    input  logic [1:0]        s_axi_arburst,
    input  logic              s_axi_arlock,
    input  logic [3:0]        s_axi_arcache,
    input  logic [2:0]        s_axi_arprot,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    output logic [ID_W-1:0]   s_axi_rid,
    output logic [127:0]      s_axi_rdata,
    output logic [1:0]        s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready
);
  import pg_tb_pkg::*;

  localparam int CH_AW = 0;
  localparam int CH_W = 1;
  localparam int CH_B = 2;
  localparam int CH_AR = 3;
  localparam int CH_R = 4;
  localparam int MAX_BURSTS = 8;
  localparam int MAX_WBEATS = 64;

  typedef struct {
    bit [ID_W-1:0]   id;
    bit [31:0]       addr;
    int              beats;
    int              sent;
    longint unsigned due;
    int unsigned     tag;
  } burst_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0]  strb;
    bit         last;
  } write_beat_t;

  typedef struct {
    bit [ID_W-1:0]   id;
    bit [1:0]        resp;
    longint unsigned due;
    bit              slow;
  } bresp_t;

  // storage and error lines, by 16-byte line
  bit [127:0] lines[bit [27:0]];
  bit [1:0]   error_lines[bit [27:0]];
  bit         error_once[bit [27:0]];

  // a read burst that covers a slow line answers that much later, once; the cycles (of this
  // model's clock count) at which it was accepted and its last beat taken are kept
  int unsigned     slow_lines[bit [27:0]];
  longint unsigned slow_accepted = 0;
  longint unsigned slow_answered = 0;
  bit [ID_W-1:0]   slow_id = '0;
  int unsigned     slow_tag = '1;

  // the same for the write response of a burst that starts on a slow write line
  int unsigned     slow_write_lines[bit [27:0]];
  longint unsigned slow_write_accepted = 0;
  longint unsigned slow_write_answered = 0;

  // settings: ready (AW, W, AR) or valid (B, R) chance per cycle in percent
  int unsigned channel_percent[5] = '{100, 100, 100, 100, 100};
  int unsigned latency_min = 2;
  int unsigned latency_max = 2;
  bit          read_interleave = 1;
  int unsigned manager_outstanding = 4;

  // what was accepted
  axi_beat_t       write_log[$];
  int unsigned     reads_accepted = 0;
  int unsigned     read_bursts_by_id[32];

  burst_t          aw_queue[$];
  write_beat_t     w_queue[$];
  bresp_t          b_queue[$];
  burst_t          ar_queue[$];
  int unsigned     next_tag = 0;
  int              r_current_tag = -1;
  longint unsigned local_cycle = 0;
  int unsigned     reset_edges = 0;
  bit              unknown_reported = 0;
  bit              reset_valid_reported = 0;
  bit              early_data_reported = 0;
  pg_rng           rng;

  initial begin
    int unsigned seed;
    int unsigned value;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed * 32'd7919 + 32'd17);
    if ($value$plusargs("AXI_READY=%d", value)) set_backpressure(value);
    if ($value$plusargs("AXI_LATENCY_MIN=%d", value)) latency_min = value;
    if ($value$plusargs("AXI_LATENCY_MAX=%d", value)) latency_max = value;
    if ($value$plusargs("AXI_INTERLEAVE=%d", value)) read_interleave = (value != 0);
    if (latency_max < latency_min) latency_max = latency_min;
  end

  // backdoor
  function automatic void write32(bit [31:0] addr, bit [31:0] data);
    bit [127:0] line;
    line = lines.exists(addr[31:4]) ? lines[addr[31:4]] : '0;
    line[32*addr[3:2]+:32] = data;
    lines[addr[31:4]] = line;
  endfunction

  function automatic bit [31:0] read32(bit [31:0] addr);
    if (!lines.exists(addr[31:4])) return '0;
    return lines[addr[31:4]][32*addr[3:2]+:32];
  endfunction

  function automatic bit [127:0] read_line(bit [31:0] addr);
    if (!lines.exists(addr[31:4])) return '0;
    return lines[addr[31:4]];
  endfunction

  function automatic void set_error_line(bit [31:0] addr, bit [1:0] resp);
    error_lines[addr[31:4]] = resp;
  endfunction

  // the line answers with an error once, then normally
  function automatic void set_error_line_once(bit [31:0] addr, bit [1:0] resp);
    error_lines[addr[31:4]] = resp;
    error_once[addr[31:4]] = 1'b1;
  endfunction

  function automatic void set_slow_line_once(bit [31:0] addr, int unsigned extra_cycles);
    slow_lines[addr[31:4]] = extra_cycles;
    slow_accepted = 0;
    slow_answered = 0;
    slow_tag = '1;
  endfunction

  function automatic void set_slow_write_once(bit [31:0] addr, int unsigned extra_cycles);
    slow_write_lines[addr[31:4]] = extra_cycles;
    slow_write_accepted = 0;
    slow_write_answered = 0;
  endfunction

  function automatic void clear_slow_lines();
    slow_write_lines.delete();
    slow_lines.delete();
    slow_tag = '1;
  endfunction

  function automatic void clear_memory();
    lines.delete();
  endfunction

  function automatic void clear_error_lines();
    error_lines.delete();
    error_once.delete();
  endfunction

  function automatic void set_backpressure(int unsigned ready_percent);
    for (int channel = 0; channel < 5; channel++) channel_percent[channel] = ready_percent;
  endfunction

  function automatic void set_latency(int unsigned minimum, int unsigned maximum);
    latency_min = minimum;
    latency_max = (maximum < minimum) ? minimum : maximum;
  endfunction

  function automatic void clear_log();
    write_log.delete();
    reads_accepted = 0;
    for (int id = 0; id < 32; id++) read_bursts_by_id[id] = 0;
  endfunction

  function automatic bit [1:0] line_resp(bit [31:0] addr);
    bit [1:0] resp;
    if (!error_lines.exists(addr[31:4])) return 2'b00;
    resp = error_lines[addr[31:4]];
    if (error_once.exists(addr[31:4])) begin
      error_lines.delete(addr[31:4]);
      error_once.delete(addr[31:4]);
    end
    return resp;
  endfunction

  function automatic int pending_write_beats();
    int beats;
    beats = 0;
    foreach (aw_queue[index]) beats += aw_queue[index].beats;
    return beats - w_queue.size();
  endfunction

  function automatic longint unsigned response_due();
    return local_cycle + rng.range(latency_min, latency_max);
  endfunction

  // request checks against the manager's rules
  function automatic void check_request(string channel, bit [ID_W-1:0] id, bit [31:0] addr, bit [7:0] len,
                                        bit [2:0] size, bit [1:0] burst, bit lock, bit [3:0] cache,
                                        bit [2:0] prot);
    bit known_id;
    known_id = (id < NUM_CORES) || (id >= 8 && id < 8 + NUM_CORES) || id == 16 || id == 17;
    require(known_id, $sformatf("axi %s: id %0d names no initiator", channel, id));
    require(size == 3'd4, $sformatf("axi %s: size %0d, expected 4", channel, size));
    require(burst == 2'b01, $sformatf("axi %s: burst type %0d, expected INCR", channel, burst));
    require(len <= 8'd15, $sformatf("axi %s: len %0d above 15", channel, len));
    require(({20'd0, addr[11:4]} + len) < 32'd256,
          $sformatf("axi %s: burst at 0x%08h len %0d crosses 4 KB", channel, addr, len));
    require(lock == 1'b0 && cache == 4'd0 && prot == 3'd0,
          $sformatf("axi %s: lock/cache/prot %0d/%0d/%0d not zero", channel, lock, cache, prot));
    require(addr >= 32'h4000_0000, $sformatf("axi %s: address 0x%08h below external memory", channel, addr));
  endfunction

  // pair address and data of write bursts in order
  function automatic void complete_writes();
    while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
      burst_t    burst;
      bit [1:0]  resp;
      bresp_t    response;
      burst = aw_queue.pop_front();
      resp = 2'b00;
      for (int beat = 0; beat < burst.beats; beat++) begin
        write_beat_t     write_beat;
        bit [31:0]  addr;
        bit [1:0]   beat_resp;
        axi_beat_t  record;
        write_beat = w_queue.pop_front();
        addr = {burst.addr[31:4], 4'h0} + 32'(16 * beat);
        if (burst.beats == 1 && write_beat.strb != '1 && write_beat.strb != '0) begin
          int first_lane;
          first_lane = 0;
          while (!write_beat.strb[first_lane]) first_lane++;
          require(burst.addr[3:0] == 4'(first_lane),
                  $sformatf("axi aw: narrow write to 0x%08h with strobes 0x%04h does not name its first byte",
                            burst.addr, write_beat.strb));
        end
        require(write_beat.last == (beat == burst.beats - 1),
              $sformatf("axi w: wlast %0d on beat %0d of %0d (id %0d, 0x%08h)", write_beat.last, beat,
                        burst.beats, burst.id, burst.addr));
        beat_resp = line_resp(addr);
        if (beat_resp == 2'b00) begin
          bit [127:0] line;
          line = read_line(addr);
          for (int lane = 0; lane < 16; lane++)
            if (write_beat.strb[lane]) line[8*lane+:8] = write_beat.data[8*lane+:8];
          lines[addr[31:4]] = line;
        end else if (resp == 2'b00 || beat_resp == 2'b11) begin
          resp = beat_resp;
        end
        record.id = burst.id;
        record.addr = addr;
        record.data = write_beat.data;
        record.strb = write_beat.strb;
        record.resp = beat_resp;
        record.cycle = local_cycle;
        write_log.push_back(record);
      end
      response.id = burst.id;
      response.resp = resp;
      response.due = response_due();
      response.slow = slow_write_lines.exists(burst.addr[31:4]);
      if (response.slow) begin
        response.due += slow_write_lines[burst.addr[31:4]];
        slow_write_lines.delete(burst.addr[31:4]);
        slow_write_accepted = pg_tb_pkg::cycle;
      end
      b_queue.push_back(response);
    end
  endfunction

  // oldest response of an id that is due, drawn at random among ids
  function automatic int pick_write_response();
    int candidates[$];
    bit [31:0] seen;
    seen = '0;
    foreach (b_queue[index]) begin
      if (!seen[b_queue[index].id]) begin
        seen[b_queue[index].id] = 1'b1;
        if (b_queue[index].due <= local_cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function automatic int find_read(int unsigned tag);
    foreach (ar_queue[index]) if (ar_queue[index].tag == tag) return index;
    return -1;
  endfunction

  function automatic int pick_read_burst();
    int candidates[$];
    bit [31:0] seen;
    int index;
    if (!read_interleave && r_current_tag >= 0) begin
      index = find_read(r_current_tag);
      if (index >= 0) return index;
    end
    seen = '0;
    foreach (ar_queue[entry]) begin
      if (!seen[ar_queue[entry].id]) begin
        seen[ar_queue[entry].id] = 1'b1;
        if (ar_queue[entry].due <= local_cycle) candidates.push_back(entry);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  always @(posedge clk) begin
    local_cycle++;
    if (rst_n !== 1'b1) begin
      if (reset_edges > 0 && !reset_valid_reported &&
          (s_axi_awvalid !== 1'b0 || s_axi_wvalid !== 1'b0 || s_axi_arvalid !== 1'b0)) begin
        fail("axi: manager drives a valid while rst_n is asserted");
        reset_valid_reported = 1;
      end
      reset_edges++;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      ar_queue.delete();
      r_current_tag = -1;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
    end else begin
      bit presenting_b;
      bit presenting_r;
      reset_edges = 0;
      reset_valid_reported = 0;
      if ($isunknown({s_axi_awvalid, s_axi_wvalid, s_axi_arvalid, s_axi_bready, s_axi_rready})) begin
        if (!unknown_reported) fail("axi: unknown value on a valid or ready of the manager");
        unknown_reported = 1;
      end

      // write data never leads its address
      if (s_axi_wvalid === 1'b1 && s_axi_awvalid !== 1'b1 && pending_write_beats() <= 0) begin
        if (!early_data_reported) fail("axi w: write data driven before its address");
        early_data_reported = 1;
      end

      // address write
      if (s_axi_awvalid === 1'b1 && s_axi_awready) begin
        burst_t burst;
        require(aw_queue.size() + b_queue.size() < manager_outstanding,
                $sformatf("axi aw: more than %0d writes outstanding", manager_outstanding));
        check_request("aw", s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awlock,
                      s_axi_awcache, s_axi_awprot);
        burst.id = s_axi_awid;
        burst.addr = s_axi_awaddr;
        burst.beats = int'(s_axi_awlen) + 1;
        burst.sent = 0;
        burst.due = 0;
        burst.tag = next_tag++;
        aw_queue.push_back(burst);
      end

      // write data
      if (s_axi_wvalid === 1'b1 && s_axi_wready) begin
        write_beat_t write_beat;
        write_beat.data = s_axi_wdata;
        write_beat.strb = s_axi_wstrb;
        write_beat.last = s_axi_wlast;
        w_queue.push_back(write_beat);
      end
      complete_writes();

      // write response
      presenting_b = s_axi_bvalid;
      if (s_axi_bvalid && s_axi_bready === 1'b1) begin
        if (b_queue[0].slow) slow_write_answered = pg_tb_pkg::cycle;
        void'(b_queue.pop_front());
        presenting_b = 0;
      end
      if (!presenting_b) begin
        int index;
        index = pick_write_response();
        if (index >= 0 && rng.percent(channel_percent[CH_B])) begin
          bresp_t response;
          response = b_queue[index];
          b_queue.delete(index);
          b_queue.push_front(response);
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= response.id;
          s_axi_bresp <= response.resp;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // address read
      if (s_axi_arvalid === 1'b1 && s_axi_arready) begin
        burst_t burst;
        require(ar_queue.size() < manager_outstanding,
                $sformatf("axi ar: more than %0d reads outstanding", manager_outstanding));
        check_request("ar", s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arlock,
                      s_axi_arcache, s_axi_arprot);
        burst.id = s_axi_arid;
        burst.addr = s_axi_araddr;
        burst.beats = int'(s_axi_arlen) + 1;
        burst.sent = 0;
        burst.due = response_due();
        burst.tag = next_tag++;
        for (int beat = 0; beat < burst.beats; beat++) begin
          bit [27:0] line;
          line = s_axi_araddr[31:4] + 28'(beat);
          if (slow_lines.exists(line)) begin
            burst.due += slow_lines[line];
            slow_lines.delete(line);
            slow_accepted = pg_tb_pkg::cycle;
            slow_id = s_axi_arid;
            slow_tag = burst.tag;
          end
        end
        ar_queue.push_back(burst);
        reads_accepted++;
        read_bursts_by_id[s_axi_arid]++;
      end

      // read data
      presenting_r = s_axi_rvalid;
      if (s_axi_rvalid && s_axi_rready === 1'b1) begin
        int index;
        index = find_read(r_current_tag);
        if (index >= 0) begin
          ar_queue[index].sent++;
          if (ar_queue[index].sent == ar_queue[index].beats) begin
            if (ar_queue[index].tag == slow_tag) slow_answered = pg_tb_pkg::cycle;
            ar_queue.delete(index);
            r_current_tag = -1;
          end
        end
        presenting_r = 0;
      end
      if (!presenting_r) begin
        int index;
        index = pick_read_burst();
        if (index >= 0 && rng.percent(channel_percent[CH_R])) begin
          bit [31:0] addr;
          bit [1:0]  resp;
          addr = {ar_queue[index].addr[31:4], 4'h0} + 32'(16 * ar_queue[index].sent);
          resp = line_resp(addr);
          r_current_tag = int'(ar_queue[index].tag);
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= ar_queue[index].id;
          s_axi_rdata <= (resp == 2'b00) ? read_line(addr) : '0;
          s_axi_rresp <= resp;
          s_axi_rlast <= (ar_queue[index].sent == ar_queue[index].beats - 1);
        end else begin
          s_axi_rvalid <= 1'b0;
          if (read_interleave) r_current_tag = -1;
        end
      end

      // ready for the next cycle
      s_axi_awready <= (aw_queue.size() < MAX_BURSTS) && rng.percent(channel_percent[CH_AW]);
      s_axi_wready <= (w_queue.size() < MAX_WBEATS) && rng.percent(channel_percent[CH_W]);
      s_axi_arready <= (ar_queue.size() < MAX_BURSTS) && rng.percent(channel_percent[CH_AR]);
    end
  end

  // handshake rules of the manager
  a_aw_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
      $stable({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awlock, s_axi_awcache,
               s_axi_awprot}))
    else fail("axi aw: valid dropped or payload changed before ready");

  a_w_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable({s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
    else fail("axi w: valid dropped or payload changed before ready");

  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid &&
      $stable({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arlock, s_axi_arcache,
               s_axi_arprot}))
    else fail("axi ar: valid dropped or payload changed before ready");

endmodule
