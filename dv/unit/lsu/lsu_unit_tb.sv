`include "pg_defs.vh"

module lsu_unit_tb;

  localparam int Ports = 2;
  localparam int RegWidth = `PG_REG_IDX_W;
  localparam int Banks = `PG_DTCM_BANKS;
  localparam int Rows = `PG_DTCM_BANK_DEPTH;
  localparam int CheckWidth = `PG_ECC_W;
  localparam int InitCycles = 4096;
  localparam logic [31:0] RemoteBase = 32'h4000_0000;
  localparam logic [31:0] ErrorBase = 32'h5000_0000;
  localparam logic [31:0] AliasBase = 32'h1000_0000;
  localparam logic [15:0] ExtRegionBase = 16'h8000;
  localparam int ExtRegionRows = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // core side
  logic hold;
  logic [1:0] mem_valid;
  logic [2*3-1:0] mem_op;
  logic [2*32-1:0] mem_base;
  logic [2*32-1:0] mem_offset;
  logic [2*32-1:0] mem_store_data;
  logic [2*RegWidth-1:0] mem_rd;
  logic [1:0] load_valid;
  logic [2*RegWidth-1:0] load_rd;
  logic [2*32-1:0] load_data;
  logic [31:0] perf_hold_bank;
  logic [31:0] perf_hold_merge;
  logic [31:0] perf_hold_remote;
  logic [31:0] perf_hold_ext;
  logic [31:0] ecc_count;
  logic [15:0] ecc_addr;
  logic ecc_uncorrectable;
  logic bus_error;
  logic dtcm_ready;

  // remote port
  logic m_rmt_req_valid;
  logic m_rmt_req_ready;
  logic [31:0] m_rmt_req_addr;
  logic m_rmt_req_write;
  logic [3:0] m_rmt_req_len;
  logic m_rmt_req_last;
  logic [127:0] m_rmt_req_wdata;
  logic [15:0] m_rmt_req_wstrb;
  logic m_rmt_rsp_valid;
  logic m_rmt_rsp_ready;
  logic [127:0] m_rmt_rsp_rdata;
  logic [1:0] m_rmt_rsp_err;
  logic m_rmt_rsp_last;

  // external port
  logic s_dtcm_req_valid;
  logic s_dtcm_req_ready;
  logic [31:0] s_dtcm_req_addr;
  logic s_dtcm_req_write;
  logic [3:0] s_dtcm_req_len;
  logic s_dtcm_req_last;
  logic [127:0] s_dtcm_req_wdata;
  logic [15:0] s_dtcm_req_wstrb;
  logic s_dtcm_rsp_valid;
  logic s_dtcm_rsp_ready;
  logic [127:0] s_dtcm_rsp_rdata;
  logic [1:0] s_dtcm_rsp_err;
  logic s_dtcm_rsp_last;

  pg_lsu #(
      .CORE_ID(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold             (hold),
      .mem_valid        (mem_valid),
      .mem_op           (mem_op),
      .mem_base         (mem_base),
      .mem_offset       (mem_offset),
      .mem_store_data   (mem_store_data),
      .mem_rd           (mem_rd),
      .load_valid       (load_valid),
      .load_rd          (load_rd),
      .load_data        (load_data),
      .perf_hold_bank   (perf_hold_bank),
      .perf_hold_merge  (perf_hold_merge),
      .perf_hold_remote (perf_hold_remote),
      .perf_hold_ext    (perf_hold_ext),
      .ecc_count        (ecc_count),
      .ecc_addr         (ecc_addr),
      .ecc_uncorrectable(ecc_uncorrectable),
      .bus_error        (bus_error),
      .dtcm_ready       (dtcm_ready),
      .m_rmt_req_valid  (m_rmt_req_valid),
      .m_rmt_req_ready  (m_rmt_req_ready),
      .m_rmt_req_addr   (m_rmt_req_addr),
      .m_rmt_req_write  (m_rmt_req_write),
      .m_rmt_req_len    (m_rmt_req_len),
      .m_rmt_req_last   (m_rmt_req_last),
      .m_rmt_req_wdata  (m_rmt_req_wdata),
      .m_rmt_req_wstrb  (m_rmt_req_wstrb),
      .m_rmt_rsp_valid  (m_rmt_rsp_valid),
      .m_rmt_rsp_ready  (m_rmt_rsp_ready),
      .m_rmt_rsp_rdata  (m_rmt_rsp_rdata),
      .m_rmt_rsp_err    (m_rmt_rsp_err),
      .m_rmt_rsp_last   (m_rmt_rsp_last),
      .s_dtcm_req_valid (s_dtcm_req_valid),
      .s_dtcm_req_ready (s_dtcm_req_ready),
      .s_dtcm_req_addr  (s_dtcm_req_addr),
      .s_dtcm_req_write (s_dtcm_req_write),
      .s_dtcm_req_len   (s_dtcm_req_len),
      .s_dtcm_req_last  (s_dtcm_req_last),
      .s_dtcm_req_wdata (s_dtcm_req_wdata),
      .s_dtcm_req_wstrb (s_dtcm_req_wstrb),
      .s_dtcm_rsp_valid (s_dtcm_rsp_valid),
      .s_dtcm_rsp_ready (s_dtcm_rsp_ready),
      .s_dtcm_rsp_rdata (s_dtcm_rsp_rdata),
      .s_dtcm_rsp_err   (s_dtcm_rsp_err),
      .s_dtcm_rsp_last  (s_dtcm_rsp_last)
  );

  int checks = 0;
  int failures = 0;

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 30) $error("%0t: %s", $time, what);
    end
  endtask

  // reference code
  logic [CheckWidth-1:0] column[32];

  task automatic build_columns();
    int next;
    next = 0;
    for (int a = 0; a < CheckWidth; a++)
      for (int b = a + 1; b < CheckWidth; b++)
        for (int c = b + 1; c < CheckWidth; c++) begin
          if ((a == 0 && b == 1 && c == 2) || (a == 3 && b == 4 && c == 5) || (a == 0 && b == 5 && c == 6))
            continue;
          column[next] = (7'd1 << a) | (7'd1 << b) | (7'd1 << c);
          next++;
        end
  endtask

  function automatic logic [38:0] reference_codeword(logic [31:0] data);
    logic [CheckWidth-1:0] check;
    check = '0;
    for (int i = 0; i < 32; i++) if (data[i]) check ^= column[i];
    return {check, data};
  endfunction

  // memory models
  logic [7:0] local_memory[65536];
  logic [7:0] remote_memory[logic [31:0]];
  logic [7:0] responder_memory[logic [31:0]];

  function automatic logic [31:0] local_word(logic [15:0] offset);
    logic [15:0] base;
    base = {offset[15:2], 2'b00};
    return {local_memory[base+3], local_memory[base+2], local_memory[base+1], local_memory[base]};
  endfunction

  function automatic logic [7:0] remote_byte(logic [31:0] address);
    if (remote_memory.exists(address)) return remote_memory[address];
    return 8'h00;
  endfunction

  function automatic bit is_remote(logic [31:0] address);
    return address[31:16] != 16'd0;
  endfunction

  function automatic bit is_load(logic [2:0] op);
    return op <= `PG_MEM_LDBU;
  endfunction

  function automatic int access_size(logic [2:0] op);
    case (op)
      `PG_MEM_LDW, `PG_MEM_STW: return 4;
      `PG_MEM_LDH, `PG_MEM_LDHU, `PG_MEM_STH: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic logic [31:0] aligned(logic [31:0] address, logic [2:0] op);
    return address & ~(32'(access_size(op)) - 32'd1);
  endfunction

  function automatic logic [7:0] model_byte(logic [31:0] address);
    if (is_remote(address)) begin
      if (address[31:28] == ErrorBase[31:28]) return 8'h00;
      if (address[31:28] == AliasBase[31:28]) return local_memory[address[15:0]];
      return remote_byte(address);
    end
    return local_memory[address[15:0]];
  endfunction

  function automatic logic [31:0] model_load(logic [31:0] address, logic [2:0] op);
    logic [31:0] start;
    logic [31:0] value;
    start = aligned(address, op);
    value = '0;
    for (int i = 0; i < access_size(op); i++) value[8*i+:8] = model_byte(start + i);
    if (address[31:28] == ErrorBase[31:28] && is_remote(address)) return 32'd0;
    case (op)
      `PG_MEM_LDH: value = {{16{value[15]}}, value[15:0]};
      `PG_MEM_LDB: value = {{24{value[7]}}, value[7:0]};
      default: ;
    endcase
    return value;
  endfunction

  task automatic model_store(logic [31:0] address, logic [2:0] op, logic [31:0] data);
    logic [31:0] start;
    start = aligned(address, op);
    for (int i = 0; i < access_size(op); i++) begin
      if (!is_remote(start)) local_memory[start[15:0]+i] = data[8*i+:8];
      else if (start[31:28] == AliasBase[31:28]) begin
        // word stores reach the own data TCM, narrower ones are refused there
        if (access_size(op) == 4) local_memory[start[15:0]+i] = data[8*i+:8];
      end else if (start[31:28] != ErrorBase[31:28]) remote_memory[start+i] = data[8*i+:8];
    end
  endtask

  // bundles
  typedef struct {
    bit valid;
    logic [2:0] op;
    logic [31:0] base;
    logic [31:0] offset;
    logic [31:0] data;
    logic [RegWidth-1:0] rd;
    logic [31:0] expected;
  } slot_t;

  typedef struct {
    slot_t slot[Ports];
    bit live;
  } bundle_t;

  bundle_t issue_queue[$];
  bundle_t ex1_bundle;
  bundle_t ex2_bundle;
  bundle_t ex3_bundle;
  int bundles_retired = 0;
  int loads_checked = 0;

  function automatic bundle_t empty_bundle();
    bundle_t bundle;
    for (int p = 0; p < Ports; p++) begin
      bundle.slot[p].valid = 1'b0;
      bundle.slot[p].op = '0;
      bundle.slot[p].base = '0;
      bundle.slot[p].offset = '0;
      bundle.slot[p].data = '0;
      bundle.slot[p].rd = '0;
      bundle.slot[p].expected = '0;
    end
    bundle.live = 1'b0;
    return bundle;
  endfunction

  function automatic slot_t make_slot(logic [2:0] op, logic [31:0] address, logic [31:0] data,
                                      logic [RegWidth-1:0] rd);
    slot_t slot;
    logic [31:0] offset;
    offset = 32'($signed(10'($urandom)));
    slot.valid = 1'b1;
    slot.op = op;
    slot.offset = offset;
    slot.base = address - offset;
    slot.data = data;
    slot.rd = rd;
    slot.expected = '0;
    return slot;
  endfunction

  task automatic push_bundle(slot_t port0, slot_t port1);
    bundle_t bundle;
    bundle = empty_bundle();
    bundle.slot[0] = port0;
    bundle.slot[1] = port1;
    bundle.live = 1'b1;
    issue_queue.push_back(bundle);
  endtask

  function automatic slot_t no_slot();
    slot_t slot;
    slot.valid = 1'b0;
    slot.op = '0;
    slot.base = '0;
    slot.offset = '0;
    slot.data = '0;
    slot.rd = '0;
    slot.expected = '0;
    return slot;
  endfunction

  // a bundle executes in the model when it is captured: loads, then stores in slot order
  task automatic model_execute(ref bundle_t bundle);
    for (int p = 0; p < Ports; p++) begin
      if (bundle.slot[p].valid && is_load(bundle.slot[p].op))
        bundle.slot[p].expected = model_load(
            bundle.slot[p].base + bundle.slot[p].offset, bundle.slot[p].op
        );
    end
    for (int p = 0; p < Ports; p++) begin
      if (bundle.slot[p].valid && !is_load(bundle.slot[p].op))
        model_store(bundle.slot[p].base + bundle.slot[p].offset, bundle.slot[p].op,
                    bundle.slot[p].data);
    end
  endtask

  // core driver: the ex1 bundle stays until an edge with hold low
  always @(negedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      mem_valid[p] <= ex1_bundle.slot[p].valid;
      mem_op[3*p+:3] <= ex1_bundle.slot[p].op;
      mem_base[32*p+:32] <= ex1_bundle.slot[p].base;
      mem_offset[32*p+:32] <= ex1_bundle.slot[p].offset;
      mem_store_data[32*p+:32] <= ex1_bundle.slot[p].data;
      mem_rd[RegWidth*p+:RegWidth] <= ex1_bundle.slot[p].rd;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !hold) begin
      for (int p = 0; p < Ports; p++) begin
        bit expect_load;
        expect_load = ex3_bundle.slot[p].valid && is_load(ex3_bundle.slot[p].op);
        expect_true(load_valid[p] == expect_load, $sformatf(
                    "port %0d load_valid %b, expected %b", p, load_valid[p], expect_load));
        if (expect_load) begin
          loads_checked++;
          expect_true(load_rd[RegWidth*p+:RegWidth] == ex3_bundle.slot[p].rd, $sformatf(
                      "port %0d load_rd %0d, expected %0d",
                      p,
                      load_rd[RegWidth*p+:RegWidth],
                      ex3_bundle.slot[p].rd
                      ));
          expect_true(load_data[32*p+:32] === ex3_bundle.slot[p].expected, $sformatf(
                      "port %0d op %0d address %08h: load_data %08h, expected %08h",
                      p,
                      ex3_bundle.slot[p].op,
                      ex3_bundle.slot[p].base + ex3_bundle.slot[p].offset,
                      load_data[32*p+:32],
                      ex3_bundle.slot[p].expected
                      ));
        end
      end
      if (ex3_bundle.live) bundles_retired++;
      ex3_bundle = ex2_bundle;
      ex2_bundle = ex1_bundle;
      model_execute(ex2_bundle);
      if (issue_queue.size() != 0) ex1_bundle = issue_queue.pop_front();
      else ex1_bundle = empty_bundle();
    end
  end

  // external port initiator
  typedef struct {
    logic [31:0] addr;
    bit write;
    logic [3:0] len;
    bit last;
    logic [127:0] wdata;
    logic [15:0] wstrb;
  } beat_t;

  typedef struct {
    logic [127:0] data;
    logic [1:0] err;
    bit last;
    bit check_data;
  } response_t;

  beat_t ext_beats[$];
  response_t ext_expected[$];
  int ext_rsp_ready_percent = 100;
  int ext_responses = 0;
  logic [127:0] last_ext_data;
  logic [1:0] last_ext_err;

  function automatic bit partial_strobe(logic [15:0] strobe);
    for (int w = 0; w < 4; w++) if (strobe[4*w+:4] != 4'h0 && strobe[4*w+:4] != 4'hF) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [127:0] model_row(logic [15:0] offset);
    logic [127:0] row;
    for (int i = 0; i < 16; i++) row[8*i+:8] = local_memory[{offset[15:4], 4'h0}+i];
    return row;
  endfunction

  // queue a burst; the model is updated in request order, which is the order of service
  task automatic ext_write_burst(logic [15:0] offset, int beats, logic [127:0] data[],
                                 logic [15:0] strobe[]);
    bit failed;
    failed = 1'b0;
    for (int i = 0; i < beats; i++) begin
      beat_t beat;
      beat.addr  = AliasBase + {offset[15:4] + 12'(i), 4'h0};
      beat.write = 1'b1;
      beat.len   = 4'(beats - 1);
      beat.last  = (i == beats - 1);
      beat.wdata = data[i];
      beat.wstrb = strobe[i];
      ext_beats.push_back(beat);
      if (partial_strobe(strobe[i])) failed = 1'b1;
      else begin
        for (int b = 0; b < 16; b++)
        if (strobe[i][b]) local_memory[{offset[15:4]+12'(i), 4'h0}+b] = data[i][8*b+:8];
      end
    end
    ext_expected.push_back('{data: '0, err: failed ? `PG_RSP_SLVERR : `PG_RSP_OKAY, last: 1'b1,
                           check_data: 1'b0});
  endtask

  task automatic ext_read_burst(logic [15:0] offset, int beats, bit check = 1'b1);
    beat_t beat;
    beat.addr  = AliasBase + {offset[15:4], 4'h0};
    beat.write = 1'b0;
    beat.len   = 4'(beats - 1);
    beat.last  = 1'b1;
    beat.wdata = '0;
    beat.wstrb = '0;
    ext_beats.push_back(beat);
    for (int i = 0; i < beats; i++)
      ext_expected.push_back('{data: model_row(offset + 16'(16 * i)), err: `PG_RSP_OKAY,
                             last: (i == beats - 1), check_data: check});
  endtask

  bit alias_owns_ext = 1'b0;
  beat_t alias_beat;
  bit alias_beat_valid = 1'b0;
  bit alias_response_valid = 1'b0;
  logic [127:0] alias_response_data;
  logic [1:0] alias_response_err;

  always @(negedge clk) begin
    if (alias_owns_ext) begin
      s_dtcm_req_valid <= alias_beat_valid;
      s_dtcm_req_addr  <= alias_beat.addr;
      s_dtcm_req_write <= alias_beat.write;
      s_dtcm_req_len   <= alias_beat.len;
      s_dtcm_req_last  <= alias_beat.last;
      s_dtcm_req_wdata <= alias_beat.wdata;
      s_dtcm_req_wstrb <= alias_beat.wstrb;
      s_dtcm_rsp_ready <= 1'b1;
    end else begin
      s_dtcm_req_valid <= ext_beats.size() != 0;
      if (ext_beats.size() != 0) begin
        s_dtcm_req_addr  <= ext_beats[0].addr;
        s_dtcm_req_write <= ext_beats[0].write;
        s_dtcm_req_len   <= ext_beats[0].len;
        s_dtcm_req_last  <= ext_beats[0].last;
        s_dtcm_req_wdata <= ext_beats[0].wdata;
        s_dtcm_req_wstrb <= ext_beats[0].wstrb;
      end
      s_dtcm_rsp_ready <= ($urandom_range(99) < ext_rsp_ready_percent);
    end
  end

  always @(posedge clk) begin
    if (s_dtcm_req_valid && s_dtcm_req_ready) begin
      if (alias_owns_ext) alias_beat_valid = 1'b0;
      else void'(ext_beats.pop_front());
    end
    if (s_dtcm_rsp_valid && s_dtcm_rsp_ready) begin
      ext_responses++;
      last_ext_data = s_dtcm_rsp_rdata;
      last_ext_err  = s_dtcm_rsp_err;
      if (alias_owns_ext) begin
        alias_response_valid = 1'b1;
        alias_response_data  = s_dtcm_rsp_rdata;
        alias_response_err   = s_dtcm_rsp_err;
      end else if (ext_expected.size() == 0) begin
        expect_true(1'b0, "external response with none expected");
      end else begin
        response_t expected;
        expected = ext_expected.pop_front();
        expect_true(s_dtcm_rsp_err == expected.err && s_dtcm_rsp_last == expected.last, $sformatf(
                    "external response err %b last %b, expected err %b last %b",
                    s_dtcm_rsp_err,
                    s_dtcm_rsp_last,
                    expected.err,
                    expected.last
                    ));
        if (expected.check_data)
          expect_true(s_dtcm_rsp_rdata === expected.data, $sformatf(
                      "external read data %032h, expected %032h", s_dtcm_rsp_rdata, expected.data));
      end
    end
  end

  // remote responder
  typedef struct {
    logic [127:0] data;
    logic [1:0] err;
    int due;
  } remote_response_t;

  remote_response_t remote_pending[$];
  beat_t remote_requests[$];
  int remote_ready_percent = 70;
  int remote_latency_max = 6;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    m_rmt_req_ready <= ($urandom_range(99) < remote_ready_percent);
    if (remote_pending.size() != 0 && remote_pending[0].due <= cycle) begin
      m_rmt_rsp_valid <= 1'b1;
      m_rmt_rsp_rdata <= remote_pending[0].data;
      m_rmt_rsp_err   <= remote_pending[0].err;
      m_rmt_rsp_last  <= 1'b1;
    end else begin
      m_rmt_rsp_valid <= 1'b0;
      m_rmt_rsp_rdata <= 'x;
      m_rmt_rsp_err   <= 'x;
      m_rmt_rsp_last  <= 'x;
    end
  end

  // the alias window goes back into the external port, as the crossbar would route it
  task automatic serve_alias(beat_t request);
    remote_response_t response;
    @(negedge clk);
    alias_beat = request;
    alias_beat.addr = {16'd0, request.addr[15:0]};
    alias_beat.len = '0;
    alias_beat.last = 1'b1;
    alias_beat_valid = 1'b1;
    alias_response_valid = 1'b0;
    while (!alias_response_valid) @(posedge clk);
    response.data = alias_response_data;
    response.err  = alias_response_err;
    response.due  = cycle + 1;
    remote_pending.push_back(response);
  endtask

  always @(posedge clk) begin
    if (m_rmt_rsp_valid && m_rmt_rsp_ready) void'(remote_pending.pop_front());
    if (m_rmt_req_valid && m_rmt_req_ready) begin
      beat_t request;
      remote_response_t response;
      request.addr  = m_rmt_req_addr;
      request.write = m_rmt_req_write;
      request.len   = m_rmt_req_len;
      request.last  = m_rmt_req_last;
      request.wdata = m_rmt_req_wdata;
      request.wstrb = m_rmt_req_wstrb;
      remote_requests.push_back(request);
      expect_true(m_rmt_req_len == 4'd0 && m_rmt_req_last, "remote request is not a single beat");
      if (request.addr[31:28] == AliasBase[31:28]) begin
        fork
          serve_alias(request);
        join_none
      end else begin
        response.err = (request.addr[31:28] == ErrorBase[31:28]) ? `PG_RSP_SLVERR : `PG_RSP_OKAY;
        // an error response carries junk that a load must not return
        response.data = (response.err == `PG_RSP_OKAY) ? '0 : {$urandom, $urandom, $urandom, $urandom};
        for (int b = 0; b < 16; b++) begin
          logic [31:0] byte_address;
          byte_address = {request.addr[31:4], 4'h0} + b;
          if (request.write && request.wstrb[b] && response.err == `PG_RSP_OKAY)
            responder_memory[byte_address] = request.wdata[8*b+:8];
          if (!request.write && responder_memory.exists(byte_address))
            response.data[8*b+:8] = responder_memory[byte_address];
        end
        response.due = cycle + 1 + $urandom_range(remote_latency_max);
        remote_pending.push_back(response);
      end
    end
  end

  // event monitors
  int uncorrectable_pulses = 0;
  int bus_error_pulses = 0;

  int hold_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && hold) hold_cycles++;
    if (ecc_uncorrectable) uncorrectable_pulses++;
    if (bus_error) bus_error_pulses++;
  end

  // helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((issue_queue.size() != 0 || ex1_bundle.live || ex2_bundle.live || ex3_bundle.live ||
            ext_beats.size() != 0 || ext_expected.size() != 0 || remote_pending.size() != 0 ||
            hold) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    // merge write-backs finish in the background
    wait_cycles(4);
    expect_true(guard < 20000, "drain timed out");
  endtask

`ifdef PG_ASAP7_MACROS
  // each bank is two macros, the second from row 2048 (offset bit 15)
  function automatic logic [38:0] backdoor_word(logic [15:0] offset);
    logic [2:0] bank_half;
    bank_half = {offset[3:2], offset[15]};
    case (bank_half)
      3'd0: return dut.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]];
      3'd1: return dut.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]];
      3'd2: return dut.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]];
      3'd3: return dut.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]];
      3'd4: return dut.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]];
      3'd5: return dut.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]];
      3'd6: return dut.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]];
      3'd7: return dut.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]];
    endcase
  endfunction

  task automatic backdoor_flip(logic [15:0] offset, logic [38:0] mask);
    logic [2:0] bank_half;
    bank_half = {offset[3:2], offset[15]};
    case (bank_half)
      3'd0: dut.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]] ^= mask;
      3'd1: dut.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]] ^= mask;
      3'd2: dut.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]] ^= mask;
      3'd3: dut.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]] ^= mask;
      3'd4: dut.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]] ^= mask;
      3'd5: dut.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]] ^= mask;
      3'd6: dut.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro.memory[offset[14:4]] ^= mask;
      3'd7: dut.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro.memory[offset[14:4]] ^= mask;
    endcase
  endtask
`else
  function automatic logic [38:0] backdoor_word(logic [15:0] offset);
    case (offset[3:2])
      2'd0: return dut.u_dtcm.g_bank[0].u_ram.memory[offset[15:4]];
      2'd1: return dut.u_dtcm.g_bank[1].u_ram.memory[offset[15:4]];
      2'd2: return dut.u_dtcm.g_bank[2].u_ram.memory[offset[15:4]];
      default: return dut.u_dtcm.g_bank[3].u_ram.memory[offset[15:4]];
    endcase
  endfunction

  task automatic backdoor_flip(logic [15:0] offset, logic [38:0] mask);
    case (offset[3:2])
      2'd0: dut.u_dtcm.g_bank[0].u_ram.memory[offset[15:4]] ^= mask;
      2'd1: dut.u_dtcm.g_bank[1].u_ram.memory[offset[15:4]] ^= mask;
      2'd2: dut.u_dtcm.g_bank[2].u_ram.memory[offset[15:4]] ^= mask;
      default: dut.u_dtcm.g_bank[3].u_ram.memory[offset[15:4]] ^= mask;
    endcase
  endtask
`endif

  task automatic compare_memory(string phase);
    int mismatches;
    mismatches = 0;
    for (int offset = 0; offset < 65536; offset += 4) begin
      logic [38:0] stored;
      logic [38:0] expected;
      stored   = backdoor_word(16'(offset));
      expected = reference_codeword(local_word(16'(offset)));
      if (stored !== expected) begin
        mismatches++;
        if (mismatches <= 5)
          $error("%s: word %04h holds %010h, expected %010h", phase, offset, stored, expected);
      end
    end
    expect_true(mismatches == 0, $sformatf(
                "%s: %0d data TCM words differ from the model", phase, mismatches));
  endtask

  function automatic logic [RegWidth-1:0] random_rd();
    return RegWidth'($urandom_range(63));
  endfunction

  // directed tests
  task automatic test_sizes();
    logic [31:0] base;
    base = 32'h0000_0400;
    push_bundle(make_slot(`PG_MEM_STW, base, 32'h8765_43A1, 1), make_slot(
                `PG_MEM_STW, base + 4, 32'hF0E1_D2C3, 2));
    for (int offset = 0; offset < 8; offset++) begin
      push_bundle(make_slot(`PG_MEM_LDB, base + offset, 0, 3), make_slot(
                  `PG_MEM_LDBU, base + offset, 0, 4));
      push_bundle(make_slot(`PG_MEM_LDH, base + offset, 0, 5), make_slot(
                  `PG_MEM_LDHU, base + offset, 0, 6));
      push_bundle(make_slot(`PG_MEM_LDW, base + offset, 0, 7), no_slot());
    end
    for (int offset = 0; offset < 4; offset++) begin
      push_bundle(make_slot(`PG_MEM_STB, base + 32'h10 + offset, 32'h5A + offset, 0), make_slot(
                  `PG_MEM_STH, base + 32'h20 + offset, 32'hC3C3_9000 + offset, 0));
      push_bundle(make_slot(`PG_MEM_LDW, base + 32'h10, 0, 8), make_slot(
                  `PG_MEM_LDW, base + 32'h20, 0, 9));
    end
    drain();
    compare_memory("sizes");
  endtask

  task automatic test_bank_conflict();
    logic [31:0] count_start;
    logic [31:0] base;
    base = 32'h0000_0800;
    push_bundle(make_slot(`PG_MEM_STW, base, 32'h1111_1111, 0), make_slot(
                `PG_MEM_STW, base + 32'h10, 32'h2222_2222, 0));
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 1), make_slot(`PG_MEM_LDW, base + 32'h20, 0, 2));
    drain();
    count_start = perf_hold_bank;
    // two loads, one bank: one hold cycle
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 1), make_slot(`PG_MEM_LDW, base + 32'h10, 0, 2));
    drain();
    expect_true(perf_hold_bank == count_start + 1, $sformatf(
                "bank conflict held %0d cycles", perf_hold_bank - count_start));
    count_start = perf_hold_bank;
    // different banks: no hold
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 1), make_slot(`PG_MEM_LDW, base + 32'h4, 0, 2));
    drain();
    expect_true(perf_hold_bank == count_start, "different banks held the pipeline");
    // a store and a load of one word: the load sees the old word, in either slot order
    push_bundle(make_slot(`PG_MEM_STW, base, 32'hAAAA_0001, 0), make_slot(`PG_MEM_LDW, base, 0, 3));
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 4), make_slot(`PG_MEM_STW, base, 32'hBBBB_0002, 0));
    push_bundle(make_slot(`PG_MEM_STW, base, 32'hCCCC_0003, 0), make_slot(
                `PG_MEM_STW, base, 32'hDDDD_0004, 0));
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 5), make_slot(`PG_MEM_LDW, base, 0, 6));
    // back-to-back conflicting bundles with dependent loads
    for (int i = 0; i < 6; i++)
      push_bundle(make_slot(`PG_MEM_STW, base + 32'h40 + 32'(16 * i), 32'h100 + i, 0), make_slot(
                  `PG_MEM_LDW, base + 32'h40 + 32'(16 * (i + 1)), 0, 7));
    drain();
    compare_memory("bank conflict");
  endtask

  task automatic test_merges();
    logic [31:0] base;
    logic [31:0] count_start;
    base = 32'h0000_0C00;
    push_bundle(make_slot(`PG_MEM_STW, base, 32'h0102_0304, 0), make_slot(
                `PG_MEM_STW, base + 4, 32'h0506_0708, 0));
    // two byte stores of one bundle to one word
    push_bundle(make_slot(`PG_MEM_STB, base, 32'hAA, 0), make_slot(`PG_MEM_STB, base + 1, 32'hBB, 0
                ));
    // overlapping halfword and byte: the higher slot wins
    push_bundle(make_slot(`PG_MEM_STH, base + 4, 32'h1234, 0), make_slot(
                `PG_MEM_STB, base + 5, 32'h99, 0));
    // load right after a merge of the same word
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 1), make_slot(`PG_MEM_LDW, base + 4, 0, 2));
    // sub-word store and load of one word in one bundle
    push_bundle(make_slot(`PG_MEM_STB, base + 2, 32'h77, 0), make_slot(`PG_MEM_LDW, base, 0, 3));
    push_bundle(make_slot(`PG_MEM_LDW, base, 0, 4), make_slot(`PG_MEM_STH, base + 2, 32'h6655, 0));
    // word store over a pending merge
    push_bundle(make_slot(`PG_MEM_STB, base + 8, 32'h11, 0), no_slot());
    push_bundle(make_slot(`PG_MEM_STW, base + 8, 32'hCAFE_F00D, 0), no_slot());
    push_bundle(make_slot(`PG_MEM_LDW, base + 8, 0, 5), no_slot());
    // a stream of byte stores on both ports
    for (int i = 0; i < 16; i++)
      push_bundle(make_slot(`PG_MEM_STB, base + 32'h40 + 32'(i), 32'(i + 1), 0), make_slot(
                  `PG_MEM_STB, base + 32'h80 + 32'(3 * i), 32'(i + 100), 0));
    for (int i = 0; i < 4; i++)
      push_bundle(make_slot(`PG_MEM_LDW, base + 32'h40 + 32'(4 * i), 0, 6), make_slot(
                  `PG_MEM_LDW, base + 32'h80 + 32'(4 * i), 0, 7));
    count_start = perf_hold_merge;
    drain();
    expect_true(perf_hold_merge > count_start, "merges never held the pipeline");
    compare_memory("merges");
  endtask

  task automatic test_ecc();
    logic [15:0] word;
    logic [31:0] saved;
    logic [31:0] count_before;
    int pulses_before;
    word = 16'h1234;
    push_bundle(make_slot(`PG_MEM_STW, {16'd0, word}, 32'h600D_CAFE, 0), no_slot());
    drain();

    // single-bit error: corrected and counted, memory keeps the flipped bit
    count_before = ecc_count;
    backdoor_flip(word, 39'd1 << 5);
    push_bundle(make_slot(`PG_MEM_LDW, {16'd0, word}, 0, 1), no_slot());
    drain();
    expect_true(ecc_count == count_before + 1, $sformatf(
                "ecc_count moved by %0d", ecc_count - count_before));
    backdoor_flip(word, 39'd1 << 5);

    // a check-bit error is corrected too
    backdoor_flip(word, 39'd1 << 36);
    push_bundle(make_slot(`PG_MEM_LDH, {16'd0, word} + 2, 0, 1), no_slot());
    drain();
    expect_true(ecc_count == count_before + 2, "check-bit error not counted");
    backdoor_flip(word, 39'd1 << 36);

    // double-bit error: raw data, address logged, event
    pulses_before = uncorrectable_pulses;
    backdoor_flip(word, (39'd1 << 3) | (39'd1 << 20));
    push_bundle(make_slot(`PG_MEM_LDW, {16'd0, word}, 0, 2), no_slot());
    local_memory[word] ^= 8'h08;
    local_memory[word+2] ^= 8'h10;
    drain();
    expect_true(uncorrectable_pulses == pulses_before + 1, "no uncorrectable event");
    expect_true(ecc_addr == word, $sformatf("ecc_addr %04h, expected %04h", ecc_addr, word));

    // a merge over the bad word writes nothing, so the model takes the store back
    pulses_before = uncorrectable_pulses;
    saved = local_word(word);
    push_bundle(make_slot(`PG_MEM_STB, {16'd0, word} + 1, 32'h55, 0), no_slot());
    drain();
    for (int i = 0; i < 4; i++) local_memory[word+i] = saved[8*i+:8];
    expect_true(uncorrectable_pulses == pulses_before + 1, "merge over a bad word raised no event");
    expect_true(backdoor_word(word) == (reference_codeword(32'h600D_CAFE
                ) ^ ((39'd1 << 3) | (39'd1 << 20))), "merge wrote over an uncorrectable word");

    // an external read of the bad row answers SLVERR with the raw data
    pulses_before = uncorrectable_pulses;
    ext_read_burst(word, 1, 1'b1);
    ext_expected[$].err = `PG_RSP_SLVERR;
    drain();
    expect_true(uncorrectable_pulses == pulses_before + 1, "external read raised no event");

    // repair the word
    backdoor_flip(word, (39'd1 << 3) | (39'd1 << 20));
    local_memory[word] ^= 8'h08;
    local_memory[word+2] ^= 8'h10;
    compare_memory("ecc");
  endtask

  task automatic test_external();
    logic [127:0] data  [];
    logic [ 15:0] strobe[];
    data   = new[4];
    strobe = new[4];
    for (int i = 0; i < 4; i++) begin
      data[i]   = {$urandom, $urandom, $urandom, $urandom};
      strobe[i] = 16'hFFFF;
    end
    strobe[2] = 16'hF0F0;
    ext_write_burst(16'h2000, 4, data, strobe);
    ext_read_burst(16'h2000, 4);
    ext_read_burst(16'h1F80, 16);
    // partial word strobe: nothing written, SLVERR
    data = new[1];
    strobe = new[1];
    data[0] = {4{32'hDEAD_BEEF}};
    strobe[0] = 16'hFF0F;
    ext_write_burst(16'h2100, 1, data, strobe);
    ext_read_burst(16'h2100, 1);
    // core traffic alongside, in another region
    for (int i = 0; i < 24; i++)
      push_bundle(make_slot(`PG_MEM_LDW, 32'h0000_3000 + 32'(4 * i), 0, 1), make_slot(
                  `PG_MEM_STW, 32'h0000_3100 + 32'(4 * i), 32'(i * 7), 0));
    ext_rsp_ready_percent = 40;
    drain();
    ext_rsp_ready_percent = 100;
    compare_memory("external");
  endtask

  // an external write and a merge of one word: either order is legal, a torn word is not
  task automatic test_external_merge_race();
    for (int trial = 0; trial < 24; trial++) begin
      logic [15:0] row;
      logic [15:0] word;
      logic [1:0] lane;
      logic [1:0] byte_index;
      logic [127:0] data;
      logic [31:0] ext_word;
      logic [31:0] merged_word;
      logic [38:0] stored;
      beat_t beat;
      row = 16'h7000 + 16'(16 * trial);
      lane = 2'(trial);
      byte_index = 2'(trial / 4);
      word = row + 16'(4 * lane);
      data = {$urandom, $urandom, $urandom, $urandom};
      ext_word = data[32*lane+:32];
      merged_word = ext_word;
      merged_word[8*byte_index+:8] = 8'hA5;
      beat.addr = AliasBase + row;
      beat.write = 1'b1;
      beat.len = '0;
      beat.last = 1'b1;
      beat.wdata = data;
      beat.wstrb = 16'hFFFF;
      push_bundle(make_slot(`PG_MEM_STB, {16'd0, word} + byte_index, 32'hA5, 0), no_slot());
      wait_cycles(1 + trial % 4);
      ext_beats.push_back(beat);
      ext_expected.push_back('{data: '0, err: `PG_RSP_OKAY, last: 1'b1, check_data: 1'b0});
      drain();
      stored = backdoor_word(word);
      expect_true((stored == reference_codeword(ext_word)) || (stored == reference_codeword(
                  merged_word)), $sformatf(
                  "trial %0d: word %04h holds %010h after an external write and a merge",
                  trial,
                  word,
                  stored
                  ));
      for (int b = 0; b < 16; b++) local_memory[row+b] = data[8*b+:8];
      for (int b = 0; b < 4; b++) local_memory[word+b] = stored[8*b+:8];
    end
    compare_memory("external and merge");
  endtask

  task automatic test_remote();
    int requests_before;
    int errors_before;
    logic [31:0] other_holds;
    logic [31:0] remote_holds;
    requests_before = remote_requests.size();
    other_holds = perf_hold_bank + perf_hold_merge + perf_hold_ext;
    remote_holds = perf_hold_remote;
    push_bundle(make_slot(`PG_MEM_STW, RemoteBase + 32'h104, 32'h1357_9BDF, 0), no_slot());
    push_bundle(make_slot(`PG_MEM_STB, RemoteBase + 32'h10B, 32'hE1, 0), make_slot(
                `PG_MEM_STH, RemoteBase + 32'h10E, 32'hBEEF, 0));
    push_bundle(make_slot(`PG_MEM_LDW, RemoteBase + 32'h104, 0, 1), make_slot(
                `PG_MEM_LDB, RemoteBase + 32'h10B, 0, 2));
    push_bundle(make_slot(`PG_MEM_LDHU, RemoteBase + 32'h10E, 0, 3), make_slot(
                `PG_MEM_LDW, 32'h0000_0104, 0, 4));
    drain();
    // every hold of these bundles waits on a remote access
    expect_true(
        perf_hold_bank + perf_hold_merge + perf_hold_ext == other_holds &&
                perf_hold_remote >= remote_holds + 12,
        $sformatf(
        "remote bundles counted %0d remote and %0d other hold cycles",
        perf_hold_remote - remote_holds,
        perf_hold_bank + perf_hold_merge + perf_hold_ext - other_holds
        ));
    expect_true(remote_requests.size() == requests_before + 6, $sformatf(
                "%0d remote requests, expected 6", remote_requests.size() - requests_before));
    if (remote_requests.size() == requests_before + 6) begin
      beat_t request;
      request = remote_requests[requests_before+1];
      expect_true(
          request.addr == RemoteBase + 32'h10B && request.wstrb == 16'h0800 &&
                  request.wdata[95:88] == 8'hE1,
          "byte store beat");
      request = remote_requests[requests_before+2];
      expect_true(
          request.addr == RemoteBase + 32'h10E && request.wstrb == 16'hC000 &&
                  request.wdata[127:112] == 16'hBEEF,
          "halfword store beat");
      // loads go first in a bundle that mixes them with stores
      request = remote_requests[requests_before];
      expect_true(request.write && request.wstrb == 16'h00F0, "word store beat");
    end
    // mixed bundle: the load is issued count_start the store
    requests_before = remote_requests.size();
    push_bundle(make_slot(`PG_MEM_STW, RemoteBase + 32'h200, 32'h2468_ACE0, 0), make_slot(
                `PG_MEM_LDW, RemoteBase + 32'h200, 0, 5));
    drain();
    expect_true(
        remote_requests.size() == requests_before + 2 &&
                !remote_requests[requests_before].write &&
                remote_requests[requests_before+1].write,
        "remote order in a bundle");
    // error responses: load returns zero, bus error event
    errors_before = bus_error_pulses;
    push_bundle(make_slot(`PG_MEM_LDW, ErrorBase + 32'h40, 0, 6), make_slot(
                `PG_MEM_STW, ErrorBase + 32'h44, 32'h1, 0));
    drain();
    expect_true(bus_error_pulses == errors_before + 2, $sformatf(
                "%0d bus error pulses", bus_error_pulses - errors_before));
    compare_memory("remote");
  endtask

  task automatic test_alias();
    alias_owns_ext = 1'b1;
    push_bundle(make_slot(`PG_MEM_STW, AliasBase + 32'h5008, 32'h7777_1234, 0), no_slot());
    push_bundle(make_slot(`PG_MEM_LDW, AliasBase + 32'h5008, 0, 1), make_slot(
                `PG_MEM_LDW, 32'h0000_5008, 0, 2));
    push_bundle(make_slot(`PG_MEM_LDH, AliasBase + 32'h500A, 0, 3), no_slot());
    drain();
    alias_owns_ext = 1'b0;
    compare_memory("alias");
  endtask

  task automatic test_defect_record();
    push_bundle(make_slot(`PG_MEM_STW, 32'h0000_FF00, 32'hDEFE_C700, 0), make_slot(
                `PG_MEM_STW, 32'h0000_FFFC, 32'h0000_00FF, 0));
    push_bundle(make_slot(`PG_MEM_LDW, 32'h0000_FF00, 0, 1), make_slot(
                `PG_MEM_LDB, 32'h0000_FFFC, 0, 2));
    drain();
    compare_memory("defect record");
  endtask

  // random test
  function automatic logic [31:0] random_address(int remote_percent);
    int pick;
    pick = $urandom_range(99);
    if (pick < remote_percent) begin
      if ($urandom_range(9) == 0) return ErrorBase + $urandom_range(255);
      return RemoteBase + $urandom_range(255);
    end
    // a small window makes conflicts and word locks frequent
    return 32'h0000_6000 + $urandom_range(127);
  endfunction

  function automatic slot_t random_slot(int remote_percent);
    if ($urandom_range(9) < 2) return no_slot();
    return make_slot(3'($urandom_range(7)), random_address(remote_percent), $urandom, random_rd());
  endfunction

  task automatic test_random(int bundles, int remote_percent);
    logic [127:0] data  [];
    logic [ 15:0] strobe[];
    for (int i = 0; i < bundles; i++) begin
      push_bundle(random_slot(remote_percent), random_slot(remote_percent));
      if ($urandom_range(15) == 0) begin
        int beats;
        logic [15:0] row;
        beats = $urandom_range(1, 4);
        row   = ExtRegionBase + 16'(16 * $urandom_range(ExtRegionRows - 5));
        if ($urandom_range(1)) begin
          data   = new[beats];
          strobe = new[beats];
          for (int j = 0; j < beats; j++) begin
            data[j] = {$urandom, $urandom, $urandom, $urandom};
            strobe[j] = {
              {4{$urandom_range(3) != 0}},
              {4{$urandom_range(3) != 0}},
              {4{$urandom_range(3) != 0}},
              {4{$urandom_range(3) != 0}}
            };
            if ($urandom_range(19) == 0) strobe[j][$urandom_range(15)] ^= 1'b1;
          end
          ext_write_burst(row, beats, data, strobe);
        end else begin
          ext_read_burst(row, $urandom_range(1, 8));
        end
      end
    end
    ext_rsp_ready_percent = 80;
    drain();
    ext_rsp_ready_percent = 100;
    compare_memory("random");
    compare_remote("random");
  endtask

  task automatic compare_remote(string phase);
    int mismatches;
    mismatches = 0;
    foreach (remote_memory[address])
      if (!responder_memory.exists(address) || responder_memory[address] !== remote_memory[address])
        mismatches++;
    foreach (responder_memory[address]) if (!remote_memory.exists(address)) mismatches++;
    expect_true(mismatches == 0, $sformatf(
                "%s: %0d remote bytes differ from the model", phase, mismatches));
  endtask

  // sequence
  initial begin
    int ready_cycle;
    build_columns();
    for (int i = 0; i < 65536; i++) local_memory[i] = 8'h00;
    ex1_bundle = empty_bundle();
    ex2_bundle = empty_bundle();
    ex3_bundle = empty_bundle();
    s_dtcm_req_valid = 1'b0;
    s_dtcm_rsp_ready = 1'b0;
    m_rmt_req_ready = 1'b0;
    m_rmt_rsp_valid = 1'b0;

    // reset, then the initialisation sweep
    wait_cycles(5);
    @(negedge clk) rst_n = 1'b1;
    ready_cycle = 0;
    while (!dtcm_ready && ready_cycle < 2 * InitCycles) begin
      @(posedge clk);
      #1;
      expect_true(dtcm_ready || !s_dtcm_req_ready, "external port ready during initialisation");
      ready_cycle++;
    end
    expect_true(ready_cycle == InitCycles, $sformatf("dtcm_ready after %0d cycles", ready_cycle));
    compare_memory("initialisation");

    test_sizes();
    test_bank_conflict();
    test_merges();
    test_ecc();
    test_external();
    test_external_merge_race();
    test_remote();
    test_alias();
    test_defect_record();
    test_random(3000, 0);
    test_random(1500, 8);

    $display("lsu: %0d bundles, %0d loads checked, %0d external responses", bundles_retired,
             loads_checked, ext_responses);
    $display("lsu: holds bank %0d merge %0d remote %0d ext %0d, ecc_count %0d", perf_hold_bank,
             perf_hold_merge, perf_hold_remote, perf_hold_ext, ecc_count);
    expect_true(perf_hold_bank + perf_hold_merge + perf_hold_remote + perf_hold_ext == hold_cycles,
                $sformatf(
                "hold counters add up to %0d, %0d hold cycles seen",
                perf_hold_bank + perf_hold_merge + perf_hold_remote + perf_hold_ext,
                hold_cycles
                ));
    expect_true(perf_hold_ext != 0, "the external port never reached its guaranteed slot");
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $error("lsu unit test failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "lsu unit test timed out");
  end

endmodule
