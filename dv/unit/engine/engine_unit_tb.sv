`include "pg_defs.vh"

module engine_unit_tb;

  import engine_ref_pkg::*;

  parameter int NUM_UNITS = 6;
  parameter int NUM_REGS = 64;

  localparam int NumCores = 4;
  localparam int Depth = `PG_PTCM_DEPTH;
  localparam int TimeLimit = 16000;
  localparam int MaxReports = 20;

  // operator mixes: default rule, single shifter and multiplier, full, alternating
  function automatic logic [3*MaxUnits-1:0] core_mix(int core);
    logic [3*MaxUnits-1:0] mix = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      mix[3*u+`PG_OPS_ALU] = 1'b1;
      case (core)
        1: begin
          mix[3*u+`PG_OPS_SHIFT] = u == NUM_UNITS - 1;
          mix[3*u+`PG_OPS_MAC]   = u == 0;
        end
        2: begin
          mix[3*u+`PG_OPS_SHIFT] = 1'b1;
          mix[3*u+`PG_OPS_MAC]   = 1'b1;
        end
        3: begin
          mix[3*u+`PG_OPS_SHIFT] = u % 2 == 1;
          mix[3*u+`PG_OPS_MAC]   = u % 2 == 0;
        end
        default: begin
          mix[3*u+`PG_OPS_SHIFT] = u == 0 || ((u == 2 || u == 3) && u < NUM_UNITS - 2) ||
              (u == NUM_UNITS - 1 && NUM_UNITS < 5);
          mix[3*u+`PG_OPS_MAC]   = 1'b1;
        end
      endcase
    end
    return mix;
  endfunction

  function automatic logic [NumCores*NUM_UNITS*3-1:0] cluster_mix();
    logic [NumCores*NUM_UNITS*3-1:0] mix;
    for (int k = 0; k < NumCores; k++) begin
      logic [3*MaxUnits-1:0] one = core_mix(k);
      for (int b = 0; b < NUM_UNITS * 3; b++) mix[k*NUM_UNITS*3+b] = one[b];
    end
    return mix;
  endfunction

  localparam logic [NumCores*NUM_UNITS*3-1:0] UnitOps = cluster_mix();

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic start;
  logic [2:0] target;
  logic [10:0] length;
  logic busy;
  logic done;
  logic error;
  logic progress;
  logic [31:0] marked;
  logic [31:0] cycles;
  logic kat_start;
  logic kat_done;
  logic kat_pass;

  logic m_req_valid;
  logic m_req_ready;
  logic [31:0] m_req_addr;
  logic m_req_write;
  logic [3:0] m_req_len;
  logic m_req_last;
  logic [127:0] m_req_wdata;
  logic [15:0] m_req_wstrb;
  logic m_rsp_valid;
  logic m_rsp_ready;
  logic [127:0] m_rsp_rdata;
  logic [1:0] m_rsp_err;
  logic m_rsp_last;

  pg_engine #(
      .CORE_ID  (0),
      .NUM_CORES(NumCores),
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS (NUM_REGS),
      .UNIT_OPS (UnitOps)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .target     (target),
      .length     (length),
      .busy       (busy),
      .done       (done),
      .error      (error),
      .progress   (progress),
      .marked     (marked),
      .cycles     (cycles),
      .kat_start  (kat_start),
      .kat_done   (kat_done),
      .kat_pass   (kat_pass),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_addr (m_req_addr),
      .m_req_write(m_req_write),
      .m_req_len  (m_req_len),
      .m_req_last (m_req_last),
      .m_req_wdata(m_req_wdata),
      .m_req_wstrb(m_req_wstrb),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_rdata(m_rsp_rdata),
      .m_rsp_err  (m_rsp_err),
      .m_rsp_last (m_rsp_last)
  );

  int checks = 0;
  int failures = 0;

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= MaxReports) $error("%0t: %s", $time, what);
    end
  endtask

  // bus handshake
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      {m_req_addr, m_req_write, m_req_len, m_req_last, m_req_wdata, m_req_wstrb}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_req_valid
  ) && !$isunknown(
      m_rsp_ready
  ));
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> !$isunknown(
      {m_req_addr, m_req_write, m_req_len, m_req_last}
  ));

  // status outputs
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  assert property (@(posedge clk) disable iff (!rst_n) kat_done |=> !kat_done);
  assert property (@(posedge clk) disable iff (!rst_n) progress |-> busy);

  // target memories and the bus responder

  bundle_t image_in[Depth];
  bit mark_in[Depth];
  bundle_t ptcm[Depth];
  bit mark_mem[Depth];
  int bundle_writes[Depth];
  fmap_t fmap;
  int target_core = 0;
  int image_length = 0;

  int req_ready_percent = 100;
  int rsp_valid_percent = 100;
  int latency_min = 5;
  int latency_max = 5;
  int error_bundle = -1;

  typedef struct {
    logic [127:0] data;
    logic [1:0] err;
    logic last;
    longint due;
  } beat_t;

  beat_t rsp_queue[$];
  longint cycle = 0;
  longint last_due = 0;
  int owed = 0;
  int last_target_window = 0;
  bit write_open = 0;
  int write_count = 0;
  logic [3:0] write_len;
  logic [1:0] write_err;
  bit low_half_valid = 0;
  int low_half_bundle = 0;
  logic [3:0][31:0] low_half;
  int bus_errors_seen = 0;
  int mark_next = 0;
  bit mark_order_broken = 0;

  function automatic logic [31:0] ptcm_base(int core);
    return `PG_ADDR_PTCM_BASE + (core << `PG_WINDOW_SHIFT);
  endfunction

  function automatic logic [31:0] repair_base(int core);
    return `PG_ADDR_CSR_BASE + `PG_REG_REPAIR_BASE + `PG_REG_REPAIR_STRIDE * core;
  endfunction

  // 1 program TCM and marks of the target, 2 its FMAP words, 0 anything else
  function automatic int window_of(logic [31:0] addr);
    logic [31:0] base = ptcm_base(target_core);
    if (addr >= base && addr < base + Depth * 32) return 1;
    if (addr >= base + `PG_MARK_OFFSET && addr < base + `PG_MARK_OFFSET + Depth * 4) return 1;
    if (addr >= repair_base(target_core) && addr < repair_base(target_core) + `PG_REP_DEFECT)
      return 2;
    return 0;
  endfunction

  task automatic bus_fault(string what);
    bus_errors_seen++;
    expect_true(0, what);
  endtask

  function automatic logic [31:0] fmap_word(int offset);
    if (offset == `PG_REP_FMAP_OP) return fmap.op;
    if (offset == `PG_REP_FMAP_MUX) return fmap.mux;
    if (offset < `PG_REP_FMAP_PATH + 4 * MaxUnits) return fmap.path[(offset-`PG_REP_FMAP_PATH)/4];
    return '0;
  endfunction

  task automatic read_beat(logic [31:0] addr, output logic [127:0] data, output logic [1:0] err);
    logic [31:0] base = ptcm_base(target_core);
    data = '0;
    err  = `PG_RSP_OKAY;
    if (addr >= base && addr < base + Depth * 32) begin
      int b = (addr - base) / 32;
      int half = ((addr - base) / 16) % 2;
      for (int i = 0; i < 4; i++) if (4 * half + i < NUM_UNITS) data[32*i+:32] = ptcm[b][4*half+i];
      if (b == error_bundle) begin
        err = `PG_RSP_SLVERR;
        error_bundle = -1;
      end
    end else if (addr >= base + `PG_MARK_OFFSET && addr < base + `PG_MARK_OFFSET + Depth * 4) begin
      int first = (addr - base - `PG_MARK_OFFSET) / 4 / 4 * 4;
      for (int i = 0; i < 4; i++) data[32*i] = mark_mem[first+i];
    end else if (window_of(addr) == 2) begin
      int first = (addr - repair_base(target_core)) / 16 * 16;
      for (int i = 0; i < 4; i++) data[32*i+:32] = fmap_word(first + 4 * i);
    end else begin
      bus_fault($sformatf(
                "read of %08h, outside the target core's program TCM, marks and FMAP words", addr));
      err = `PG_RSP_DECERR;
    end
  endtask

  task automatic write_beat(logic [31:0] addr, logic [127:0] data, logic [15:0] strobes,
                            output logic [1:0] err);
    logic [31:0] base = ptcm_base(target_core);
    err = `PG_RSP_OKAY;
    if (addr >= base && addr < base + Depth * 32) begin
      int b = (addr - base) / 32;
      int half = ((addr - base) / 16) % 2;
      if (b >= image_length)
        bus_fault($sformatf("write of bundle %0d, beyond the image of %0d", b, image_length));
      if (strobes != '1) begin
        bus_fault($sformatf("program TCM write of bundle %0d with strobes %04h", b, strobes));
        err = `PG_RSP_SLVERR;
      end else if (half == 0) begin
        for (int i = 0; i < 4; i++) low_half[i] = data[32*i+:32];
        low_half_valid  = 1;
        low_half_bundle = b;
        if (NUM_UNITS <= 4) begin
          for (int i = 0; i < NUM_UNITS; i++) ptcm[b][i] = data[32*i+:32];
          mark_mem[b] = 0;
          bundle_writes[b]++;
        end
      end else begin
        if (!low_half_valid || low_half_bundle != b) begin
          bus_fault($sformatf("high half of bundle %0d without its low half", b));
          err = `PG_RSP_SLVERR;
        end else if (NUM_UNITS > 4) begin
          for (int i = 0; i < 4; i++) ptcm[b][i] = low_half[i];
          for (int i = 4; i < NUM_UNITS; i++) ptcm[b][i] = data[32*(i-4)+:32];
          mark_mem[b] = 0;
          bundle_writes[b]++;
        end
        low_half_valid = 0;
      end
    end else if (addr >= base + `PG_MARK_OFFSET && addr < base + `PG_MARK_OFFSET + Depth * 4) begin
      int first = (addr - base - `PG_MARK_OFFSET) / 4 / 4 * 4;
      for (int i = 0; i < 4; i++) begin
        if (strobes[4*i+:4] == 4'hF) begin
          if (first + i >= image_length)
            bus_fault($sformatf(
                      "mark write of bundle %0d, beyond the image of %0d", first + i, image_length
                      ));
          mark_mem[first+i] = data[32*i];
          if (first + i != mark_next) mark_order_broken = 1;
          mark_next = first + i + 1;
        end else if (strobes[4*i+:4] != 4'h0) begin
          bus_fault($sformatf("mark write of bundle %0d with strobes %h", first + i, strobes[4*i+:4]
                    ));
          err = `PG_RSP_SLVERR;
        end
      end
    end else begin
      bus_fault($sformatf("write of %08h, outside the target core's program TCM and marks", addr));
      err = `PG_RSP_DECERR;
    end
  endtask

  function automatic longint due_time();
    longint due = cycle + $urandom_range(latency_max, latency_min);
    if (due < last_due) due = last_due;
    last_due = due;
    return due;
  endfunction

  bit bus_trace = 0;

  task automatic take_request();
    logic [1:0] err;
    logic [127:0] data;
    int window = window_of(m_req_addr);
    bit first_beat = !(m_req_write && write_open);
    if (bus_trace)
      $display(
          "%0t: request %s %08h len %0d last %0d strobes %04h",
          $time,
          m_req_write ? "write" : "read",
          m_req_addr,
          m_req_len,
          m_req_last,
          m_req_wstrb
      );
    if (first_beat) begin
      if (owed > 0 && window != last_target_window)
        bus_fault($sformatf(
                  "request to %08h, a new target, with %0d responses owed", m_req_addr, owed));
      last_target_window = window;
      if ((m_req_addr & 32'hFF0) + 16 * (m_req_len + 1) > 32'h1000)
        bus_fault($sformatf("burst at %08h of %0d beats crosses 4 KB", m_req_addr, m_req_len + 1));
    end
    if (!m_req_write) begin
      if (write_open) bus_fault("read request inside a write burst");
      if (!m_req_last) bus_fault("read request without req_last");
      for (int beat = 0; beat <= m_req_len; beat++) begin
        beat_t r;
        read_beat((m_req_addr & ~32'hF) + 16 * beat, data, err);
        r.data = data;
        r.err  = err;
        r.last = beat == m_req_len;
        r.due  = due_time();
        rsp_queue.push_back(r);
        owed++;
      end
    end else begin
      if (!write_open) begin
        write_open  = 1;
        write_count = 0;
        write_len   = m_req_len;
        write_err   = `PG_RSP_OKAY;
      end else if (m_req_len != write_len) bus_fault("req_len changes inside a write burst");
      write_beat(m_req_addr & ~32'hF, m_req_wdata, m_req_wstrb, err);
      if (err != `PG_RSP_OKAY) write_err = err;
      if (m_req_last != (write_count == int'(write_len)))
        bus_fault("req_last on the wrong beat of a write burst");
      if (write_count == int'(write_len)) begin
        beat_t r;
        r.data = '0;
        r.err  = write_err;
        r.last = 1;
        r.due  = due_time();
        rsp_queue.push_back(r);
        owed++;
        write_open = 0;
      end else write_count++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rsp_queue.delete();
      owed = 0;
      write_open = 0;
      low_half_valid = 0;
      last_due = 0;
      m_req_ready <= 1'b0;
      m_rsp_valid <= 1'b0;
      m_rsp_rdata <= '0;
      m_rsp_err   <= '0;
      m_rsp_last  <= 1'b0;
    end else begin
      if (m_req_valid && m_req_ready) take_request();
      if (m_rsp_valid && m_rsp_ready) begin
        if (bus_trace) $display("%0t: response err %0d last %0d", $time, m_rsp_err, m_rsp_last);
        void'(rsp_queue.pop_front());
        owed--;
      end
      m_req_ready <= $urandom_range(99) < req_ready_percent;
      if (!(m_rsp_valid && !m_rsp_ready)) begin
        if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle && $urandom_range(
                99
            ) < rsp_valid_percent) begin
          m_rsp_valid <= 1'b1;
          m_rsp_rdata <= rsp_queue[0].data;
          m_rsp_err   <= rsp_queue[0].err;
          m_rsp_last  <= rsp_queue[0].last;
        end else m_rsp_valid <= 1'b0;
      end
    end
  end

  // images and fault maps

  config_t cfg;

  function automatic config_t config_of(int core);
    config_t c;
    c.unit_count = NUM_UNITS;
    c.regs = NUM_REGS;
    c.mix = core_mix(core);
    return c;
  endfunction

  function automatic logic [31:0] slot_word(int cls, int op, int sense, int pred, int rd, int ra,
                                            int rb, int fn);
    return {3'(cls), 3'(op), 1'(sense), 3'(pred), 6'(rd), 6'(ra), 6'(rb), 4'(fn)};
  endfunction

  function automatic int pick_register();
    return $urandom_range(11);
  endfunction

  // a random operation for unit u, or a NOP when no free destination turns up
  function automatic logic [31:0] random_slot(int u, ref bit [63:0] gpr_used,
                                              ref bit [7:0] pred_used, ref bit [3:0] acc_used);
    int weight_alu = 35;
    int weight_shift = has_operator(cfg, u, `PG_OPS_SHIFT) ? 15 : 0;
    int weight_mac = has_operator(cfg, u, `PG_OPS_MAC) ? 20 : 0;
    int weight_mem = load_store_unit(cfg, u) ? 35 : 0;
    int weight_ctrl = u == 0 ? 5 : 0;
    int weight_nop = 20;
    int total = weight_alu + weight_shift + weight_mac + weight_mem + weight_ctrl + weight_nop;
    int pick = $urandom_range(total - 1);
    int pred = 0;
    int sense = 0;
    int rd = pick_register();
    int ra = pick_register();
    int rb = pick_register();
    int op;
    int chance = $urandom_range(99);
    if (chance < 25) begin
      pred  = $urandom_range(7, 1);
      sense = $urandom_range(1);
    end else if (chance < 27) sense = 1;
    for (int tries = 0; tries < 8 && gpr_used[rd]; tries++) rd = pick_register();

    if (pick < weight_nop) begin
      if ($urandom_range(9) == 0) return {3'd0, 29'($urandom)};
      return '0;
    end
    pick -= weight_nop;

    if (pick < weight_alu) begin
      op = $urandom_range(7);
      if (op == `PG_ALU_CMP || op == `PG_ALU_CMPI) begin
        int pd = $urandom_range(7, 1);
        if (pred_used[pd]) return '0;
        pred_used[pd] = 1;
        return slot_word(1, op, sense, pred, {3'($urandom_range(5)), 3'(pd)}, ra, rb, $urandom);
      end
      if (gpr_used[rd]) return '0;
      gpr_used[rd] = 1;
      return slot_word(
          1, op, sense, pred, rd, ra, rb, op == `PG_ALU_RR ? $urandom_range(11) : $urandom
      );
    end
    pick -= weight_alu;

    if (pick < weight_shift) begin
      if (gpr_used[rd]) return '0;
      gpr_used[rd] = 1;
      return slot_word(2, $urandom_range(2), sense, pred, rd, ra, rb, $urandom_range(4));
    end
    pick -= weight_shift;

    if (pick < weight_mac) begin
      op = $urandom_range(5);
      if (op == `PG_MAC_MUL || op == `PG_MAC_ACCRD) begin
        if (gpr_used[rd]) return '0;
        gpr_used[rd] = 1;
      end else begin
        int acc = $urandom_range(3);
        if (acc_used[acc]) return '0;
        acc_used[acc] = 1;
        rd = acc;
      end
      return slot_word(3, op, sense, pred, rd, ra, rb, $urandom_range(7));
    end
    pick -= weight_mac;

    if (pick < weight_mem) begin
      op = $urandom_range(7);
      if (op <= `PG_MEM_LDBU) begin
        if (gpr_used[rd]) return '0;
        gpr_used[rd] = 1;
      end
      return slot_word(4, op, sense, pred, rd, ra, rb, $urandom);
    end

    op = $urandom_range(6);
    if (op == `PG_CTRL_CALL) begin
      if (gpr_used[rd]) return '0;
      gpr_used[rd] = 1;
    end
    if (op == `PG_CTRL_LOOP || op == `PG_CTRL_LOOPR)
      return {
        3'd5,
        3'(op),
        1'(sense),
        3'(pred),
        1'($urandom),
        5'($urandom),
        6'(ra),
        10'($urandom_range(40, 3))
      };
    return slot_word(5, op, sense, pred, rd, ra, rb, $urandom);
  endfunction

  function automatic bundle_t random_bundle();
    bundle_t b = '0;
    bit [63:0] gpr_used = '0;
    bit [7:0] pred_used = '0;
    bit [3:0] acc_used = '0;
    for (int u = 0; u < NUM_UNITS; u++) b[u] = random_slot(u, gpr_used, pred_used, acc_used);
    return b;
  endfunction

  // a bundle made illegal in one of a few plain ways
  function automatic bundle_t illegal_bundle();
    bundle_t b = random_bundle();
    int u = $urandom_range(NUM_UNITS - 1);
    case ($urandom_range(
        4
    ))
      0: b[u][31:29] = 3'($urandom_range(7, 6));
      1: b[u] = slot_word(1, `PG_ALU_RR, 0, 0, 20, 1, 2, $urandom_range(15, 12));
      2: begin
        b[0] = slot_word(1, `PG_ALU_ADDI, 0, 0, 13, 1, 0, 0);
        b[NUM_UNITS-1] = slot_word(1, `PG_ALU_ADDI, 0, 0, 13, 2, 0, 0);
      end
      3: b[NUM_UNITS-1] = slot_word(5, `PG_CTRL_BR, 0, 0, 0, 0, 0, 0);
      default: b[0] = slot_word(4, `PG_MEM_LDW, 0, 0, 14, 3, 0, 0);
    endcase
    if (bundle_legal(b, cfg)) b[NUM_UNITS-1][31:29] = 3'd7;
    return b;
  endfunction

  function automatic fmap_t mask_fmap(fmap_t raw);
    fmap_t m = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < 3; c++) m.op[3*u+c] = raw.op[3*u+c] && has_operator(cfg, u, c);
      m.mux[2*u+:2] = raw.mux[2*u+:2];
      for (int k = 0; k < 2; k++)
      for (int p = 0; p < NUM_UNITS; p++) m.path[u][16*k+2*p+:2] = raw.path[u][16*k+2*p+:2];
    end
    return m;
  endfunction

  // a path that the image uses as written: a producer one or two bundles before a reader
  function automatic fmap_t live_path_fault();
    fmap_t f = '0;
    for (int tries = 0; tries < 64 && image_length > 2; tries++) begin
      int  b = $urandom_range(image_length - 1, 1);
      int  c = $urandom_range(NUM_UNITS - 1);
      int  q = b > 1 ? $urandom_range(1) : 0;
      op_t reader = decode(image_in[b][c], cfg);
      for (int p = 0; p < NUM_UNITS; p++) begin
        op_t producer = decode(image_in[b-1-q][p], cfg);
        if (!producer.write_gpr || producer.kind != KindAlu) continue;
        if (reader.read_a && reader.reg_a == producer.dest) f.path[c][16*`PG_OPERAND_A+2*p+q] = 1;
        else if (reader.read_b && reader.reg_b == producer.dest)
          f.path[c][16*`PG_OPERAND_B+2*p+q] = 1;
        if (f != 0) return f;
      end
    end
    f.path[$urandom_range(NUM_UNITS-1)][
        $urandom_range(1)*16+2*$urandom_range(NUM_UNITS-1)+$urandom_range(1)] = 1;
    return f;
  endfunction

  function automatic fmap_t one_fault();
    fmap_t f = '0;
    int kind = $urandom_range(9);
    int u = $urandom_range(NUM_UNITS - 1);
    if (kind < 4) begin
      int c;
      do c = $urandom_range(2); while (!has_operator(cfg, u, c));
      f.op[3*u+c] = 1;
    end else if (kind < 7) f.mux[2*u+$urandom_range(1)] = 1;
    else if (kind < 9) f = live_path_fault();
    else f.path[u][16*$urandom_range(1)+2*$urandom_range(NUM_UNITS-1)+$urandom_range(1)] = 1;
    return f;
  endfunction

  function automatic string fmap_text(fmap_t f);
    string text = $sformatf("op %06h mux %04h", f.op[3*NUM_UNITS-1:0], f.mux[2*NUM_UNITS-1:0]);
    for (int c = 0; c < NUM_UNITS; c++)
    if (f.path[c] != 0) text = {text, $sformatf(" path%0d %08h", c, f.path[c])};
    return text;
  endfunction

  // runs

  int single_needed = 0;
  int single_marked = 0;
  int single_none = 0;
  int multi_needed = 0;
  int multi_marked = 0;
  int multi_none = 0;
  int multi_marked_with_solution = 0;
  int uncertain_bundles = 0;
  int illegal_bundles = 0;
  int rotations_seen = 0;
  int nop_moves_seen = 0;
  bit engine_alive = 1;

  task automatic load_image(int core, int bundles, int illegal_percent);
    target_core = core;
    cfg = config_of(core);
    image_length = bundles;
    for (int b = 0; b < Depth; b++) begin
      image_in[b] = ($urandom_range(99) < illegal_percent) ? illegal_bundle() : random_bundle();
      mark_in[b]  = $urandom_range(1);
    end
  endtask

  task automatic prepare_memories();
    for (int b = 0; b < Depth; b++) begin
      ptcm[b] = image_in[b];
      mark_mem[b] = mark_in[b];
      bundle_writes[b] = 0;
    end
    mark_next = 0;
    mark_order_broken = 0;
  endtask

  task automatic report_case(int b, string reason, history_list_t hist);
    if (failures > MaxReports) return;
    $display("  case: units %0d, core %0d, bundle %0d, fault map %s", NUM_UNITS, target_core, b,
             fmap_text(fmap));
    $display("    input  %s", bundle_text(image_in[b], NUM_UNITS));
    $display("    output %s, mark %0d", bundle_text(ptcm[b], NUM_UNITS), mark_mem[b]);
    for (int m = History - 1; m >= 0; m--)
      if (hist[m].valid)
        $display(
            "    bundle %0d as rewritten %s, issue %0d",
            b - 1 - m,
            bundle_text(
                hist[m].bundle, NUM_UNITS
            ),
            hist[m].issue
        );
    $display("    %s", reason);
  endtask

  // the first bundle of a loop body, three after a loop set-up
  function automatic bit loop_entry(int b);
    op_t setup;
    if (b < 3) return 0;
    setup = decode(image_in[b-3][0], cfg);
    return setup.ctrl && (image_in[b-3][0][28:26] == `PG_CTRL_LOOP ||
                          image_in[b-3][0][28:26] == `PG_CTRL_LOOPR);
  endfunction

  // the third bundle of a loop body, five after a legal loop set-up
  function automatic bit loop_third(int b);
    logic [31:0] setup;
    bit loop_op;
    if (b < 5 || !bundle_legal(image_in[b-5], cfg)) return 0;
    setup   = image_in[b-5][0];
    loop_op = (setup[28:26] == `PG_CTRL_LOOP) || (setup[28:26] == `PG_CTRL_LOOPR);
    return decode(setup, cfg).ctrl && loop_op;
  endfunction

  // every bundle of the image against the rules, with the engine's own output as history
  task automatic check_image(string label, bit multiple);
    history_list_t hist;
    history_list_t empty;
    int uncertain = 0;
    int count_marked = 0;
    int issue;
    for (int m = 0; m < History; m++) begin
      hist[m].valid  = 0;
      empty[m].valid = 0;
    end
    for (int b = 0; b < image_length; b++) begin
      bundle_t in_bundle = image_in[b];
      bundle_t out_bundle = ptcm[b];
      bit mark = mark_mem[b];
      bit legal = bundle_legal(in_bundle, cfg);
      bit certain = uncertain == 0;
      count_marked += mark;
      if (!legal) begin
        illegal_bundles++;
        checks++;
        if (out_bundle != in_bundle || mark) begin
          failures++;
          report_case(b, "illegal bundle changed or marked", hist);
        end
        uncertain = History + 1;
      end else begin
        bit stays = every_operation_stays(in_bundle, loop_third(b), hist, cfg, fmap);
        bit exists = 1;
        if (!certain) uncertain_bundles++;
        if (certain && !stays)
          exists = permutation_exists(in_bundle, loop_entry(b), loop_third(b), hist, cfg, fmap);
        if (certain && !stays) begin
          if (multiple) begin
            multi_needed++;
            multi_marked += mark;
            multi_none += !exists;
            multi_marked_with_solution += mark && exists;
          end else begin
            single_needed++;
            single_marked += mark;
            single_none += !exists;
          end
        end
        checks++;
        if (mark) begin
          if (out_bundle != in_bundle) begin
            failures++;
            report_case(b, "marked bundle changed", hist);
          end else if (certain && !multiple && exists) begin
            failures++;
            report_case(b, "single fault: marked, but a legal permutation exists", hist);
          end else if (certain && stays) begin
            failures++;
            report_case(b, "marked, but every operation can stay", hist);
          end
        end else begin
          string fault;
          if (certain) fault = output_fault(in_bundle, out_bundle, loop_third(b), hist, cfg, fmap);
          else fault = output_fault(in_bundle, out_bundle, loop_third(b), empty, cfg, fmap);
          if (fault == "" && certain && stays && out_bundle != in_bundle)
            fault = "changed, but every operation can stay";
          if (fault != "") begin
            failures++;
            report_case(b, fault, hist);
          end
          if (out_bundle != in_bundle) begin
            bit nop_moved = 0;
            for (int u = 0; u < NUM_UNITS; u++)
            if (decode(in_bundle[u], cfg).nop != decode(out_bundle[u], cfg).nop) nop_moved = 1;
            if (nop_moved) nop_moves_seen++;
            else rotations_seen++;
          end
        end
      end
      issue = legal ? issue_time(in_bundle, hist, cfg) : previous_issue(hist) + 1;
      for (int m = History - 1; m > 0; m--) hist[m] = hist[m-1];
      hist[0].valid   = 1;
      hist[0].illegal = !legal;
      hist[0].bundle  = out_bundle;
      hist[0].issue   = issue;
      if (uncertain > 0) uncertain--;
    end
    for (int b = 0; b < image_length; b++)
      expect_true(bundle_writes[b] == (ptcm[b] != image_in[b] ? 1 : 0), $sformatf(
                  "%s: bundle %0d written %0d times, changed %0d",
                  label,
                  b,
                  bundle_writes[b],
                  ptcm[b] != image_in[b]
                  ));
    for (int b = image_length; b < Depth && b < image_length + 16; b++)
      expect_true(ptcm[b] == image_in[b] && mark_mem[b] == mark_in[b], $sformatf(
                  "%s: bundle %0d beyond the image was touched", label, b));
    expect_true(marked == count_marked, $sformatf(
                "%s: marked reports %0d, the marks count %0d", label, marked, count_marked));
  endtask

  // one engine run; returns the cycles from the start pulse to done
  task automatic run_engine(string label, output int took, input bit expect_error = 0,
                            input int restart_at = 0);
    int progress_count = 0;
    int limit = 64 * image_length + 4000;
    int watchdog = 0;
    bit busy_dropped = 0;
    took = 0;
    $display("%0t: %s, core %0d, %0d bundles", $time, label, target_core, image_length);
    prepare_memories();
    @(posedge clk);
    start  <= 1'b1;
    target <= 3'(target_core);
    length <= 11'(image_length);
    @(posedge clk);
    start <= 1'b0;
    took = 1;
    while (done !== 1'b1 && watchdog < limit) begin
      @(posedge clk);
      if (progress === 1'b1) progress_count++;
      if (watchdog > 0 && busy !== 1'b1 && done !== 1'b1) busy_dropped = 1;
      start <= restart_at > 0 && watchdog == restart_at;
      watchdog++;
      took++;
    end
    start <= 1'b0;
    expect_true(!busy_dropped, $sformatf("%s: busy fell before done", label));
    if (done !== 1'b1) begin
      expect_true(0, $sformatf("%s: no done within %0d cycles", label, limit));
      engine_alive = 0;
      return;
    end
    @(posedge clk);
    expect_true(busy === 1'b0, $sformatf("%s: busy after done", label));
    if (expect_error) begin
      expect_true(error === 1'b1, $sformatf("%s: no error after a bus error answer", label));
      return;
    end
    expect_true(error === 1'b0, $sformatf("%s: error without a bus error answer", label));
    expect_true(progress_count == image_length, $sformatf(
                "%s: %0d progress pulses for %0d bundles", label, progress_count, image_length));
    expect_true(cycles >= took - 2 && cycles <= took + 2, $sformatf(
                "%s: cycles reports %0d, the run took %0d", label, cycles, took));
    expect_true(!mark_order_broken && mark_next == image_length, $sformatf(
                "%s: mark writes not one per bundle in bundle order", label));
    repeat (4) @(posedge clk);
    expect_true(owed == 0 && rsp_queue.size() == 0, $sformatf("%s: responses left after done", label
                ));
  endtask

  task automatic set_bus(int ready_percent, int valid_percent, int min_latency, int max_latency);
    req_ready_percent = ready_percent;
    rsp_valid_percent = valid_percent;
    latency_min = min_latency;
    latency_max = max_latency;
  endtask

  task automatic random_bus();
    if ($urandom_range(1))
      set_bus($urandom_range(90, 40), $urandom_range(90, 40), 4, $urandom_range(16, 5));
    else set_bus(100, 100, 5, 5);
  endtask

  // directed cases

  function automatic logic [31:0] addi(int rd, int ra, int imm);
    return slot_word(1, `PG_ALU_ADDI, 0, 0, rd, ra, 0, 0) | 32'(imm & 10'h3FF);
  endfunction

  function automatic logic [31:0] store_word(int data, int base);
    return slot_word(4, `PG_MEM_STW, 0, 0, data, base, 0, 0);
  endfunction

  function automatic logic [31:0] load_word(int rd, int base);
    return slot_word(4, `PG_MEM_LDW, 0, 0, rd, base, 0, 0);
  endfunction

  task automatic directed_image(int core, int bundles);
    target_core = core;
    cfg = config_of(core);
    image_length = bundles;
    for (int b = 0; b < Depth; b++) begin
      image_in[b] = '0;
      mark_in[b]  = 1'b1;
    end
  endtask

  task automatic expect_bundle(string label, int b, bundle_t expected, bit expected_mark);
    expect_true(ptcm[b] == expected && mark_mem[b] == expected_mark, $sformatf(
                "%s: bundle %0d is %s mark %0d, expected %s mark %0d",
                label,
                b,
                bundle_text(
                    ptcm[b], NUM_UNITS
                ),
                mark_mem[b],
                bundle_text(
                    expected, NUM_UNITS
                ),
                expected_mark
                ));
  endtask

  // lowest unit above the given one with a shifter in core 0's mix
  function automatic int next_shifter(int above);
    logic [3*MaxUnits-1:0] mix = core_mix(0);
    for (int u = above + 1; u < NUM_UNITS; u++) if (mix[3*u+`PG_OPS_SHIFT]) return u;
    return -1;
  endfunction

  // every slot full, shifter of unit 0 faulty: the shift rotates with an ALU operation on the
  // next shifter
  task automatic case_rotation();
    fmap_t f = '0;
    bundle_t expected;
    int partner = next_shifter(0);
    int took;
    directed_image(0, 2);
    image_in[0][0] = slot_word(2, `PG_SHIFT_RI, 0, 0, 20, 1, 3 << 1, `PG_SFN_SHL);
    for (int u = 1; u < NUM_UNITS; u++) image_in[0][u] = addi(21 + u, 2 + u, u);
    image_in[1] = image_in[0];
    for (int u = 1; u < NUM_UNITS; u++) image_in[1][u] = '0;
    image_in[1][0] = slot_word(2, `PG_SHIFT_RI, 0, 0, 20, 1, 3 << 1, `PG_SFN_SHL);
    f.op[`PG_OPS_SHIFT] = 1;
    fmap = mask_fmap(f);
    set_bus(100, 100, 5, 5);
    run_engine("rotation", took);
    if (!engine_alive) return;
    check_image("rotation", 0);
    expected = image_in[0];
    expected[0] = image_in[0][partner];
    expected[partner] = image_in[0][0];
    expect_bundle("rotation with no NOP slot", 0, expected, 0);
    expected = '0;
    expected[partner] = image_in[1][0];
    expect_bundle("shift moved to a NOP slot", 1, expected, 0);
  endtask

  // the rotation through unit 2 would need a faulty result path into unit 0, so the search
  // must return through the next shifter above unit 2 instead, or through unit 1 where unit 2
  // has the only other shifter
  task automatic case_rotation_path();
    fmap_t f = '0;
    bundle_t expected;
    int last = next_shifter(2);
    int took;
    directed_image(0, 2);
    image_in[0][1] = slot_word(1, `PG_ALU_RR, 0, 0, 1, 4, 5, `PG_FN_ADD);
    image_in[1][0] = slot_word(2, `PG_SHIFT_RI, 0, 0, 20, 6, 3 << 1, `PG_SFN_SHL);
    for (int u = 1; u < NUM_UNITS; u++) image_in[1][u] = addi(21 + u, 2 + u, u);
    image_in[1][2] = slot_word(1, `PG_ALU_RR, 0, 0, 10, 1, 0, `PG_FN_ADD);
    f.op[`PG_OPS_SHIFT] = 1;
    f.path[0][16*`PG_OPERAND_A+2*1+`PG_PATH_RESULT] = 1;
    fmap = mask_fmap(f);
    set_bus(80, 60, 4, 8);
    run_engine("rotation around a faulty path", took);
    if (!engine_alive) return;
    check_image("rotation around a faulty path", 1);
    expected = image_in[1];
    if (last >= 0) begin
      expected[0] = image_in[1][last];
      expected[last] = image_in[1][0];
    end else begin
      expected[0] = image_in[1][1];
      expected[1] = image_in[1][2];
      expected[2] = image_in[1][0];
    end
    expect_bundle("rotation around a faulty path", 1, expected, 0);
  endtask

  // a faulty result path from unit 0 into the store data of the first load-store unit
  task automatic case_store_pair();
    fmap_t f = '0;
    bundle_t expected;
    int first = NUM_UNITS - 2;
    int took;
    directed_image(0, 4);
    image_in[0][0] = slot_word(1, `PG_ALU_RR, 0, 0, 1, 2, 3, `PG_FN_ADD);
    image_in[1][first] = store_word(1, 8);
    image_in[1][first+1] = store_word(2, 8);
    image_in[2][0] = slot_word(1, `PG_ALU_RR, 0, 0, 1, 2, 3, `PG_FN_SUB);
    image_in[3][first] = store_word(1, 8);
    image_in[3][first+1] = load_word(9, 10);
    f.path[first][16*`PG_OPERAND_B+2*0+`PG_PATH_RESULT] = 1;
    fmap = mask_fmap(f);
    set_bus(70, 70, 4, 9);
    run_engine("store pair", took);
    if (!engine_alive) return;
    check_image("store pair", 0);
    expect_bundle("two stores to one word", 1, image_in[1], 1);
    expected = image_in[3];
    expected[first] = image_in[3][first+1];
    expected[first+1] = image_in[3][first];
    expect_bundle("store exchanged with a load", 3, expected, 0);
    expect_bundle("producer bundle", 0, image_in[0], 0);
  endtask

  // every multiplier faulty: multiply bundles are marked, the others left alone
  task automatic case_unfixable();
    fmap_t f = '0;
    int took;
    directed_image(0, 3);
    image_in[0][0] = slot_word(3, `PG_MAC_MUL, 0, 0, 5, 1, 2, 0);
    image_in[1][0] = addi(6, 1, 7);
    image_in[2][0] = slot_word(3, `PG_MAC_MAC, 0, 0, 1, 3, 4, 0);
    for (int u = 0; u < NUM_UNITS; u++) f.op[3*u+`PG_OPS_MAC] = 1;
    fmap = mask_fmap(f);
    set_bus(100, 100, 5, 5);
    run_engine("unfixable", took);
    if (!engine_alive) return;
    check_image("unfixable", 1);
    expect_bundle("multiply with no healthy multiplier", 0, image_in[0], 1);
    expect_bundle("bundle without a multiply", 1, image_in[1], 0);
    expect_bundle("accumulate with no healthy multiplier", 2, image_in[2], 1);
  endtask

  // a write-back path of the last load-store unit into operand A of unit 0 is faulty: the third
  // bundle of the loop body moves its reader off unit 0, the fourth keeps it
  task automatic case_loop_third();
    fmap_t f = '0;
    bundle_t expected;
    logic [31:0] reader = slot_word(1, `PG_ALU_RR, 0, 0, 12, 4, 5, `PG_FN_ADD);
    int took;
    directed_image(0, 7);
    image_in[0][0] = {3'd5, `PG_CTRL_LOOP, 1'b0, 3'd0, 1'b0, 5'd0, 6'd4, 10'd4};
    image_in[5][0] = reader;
    image_in[6][0] = reader;
    f.path[0][16*`PG_OPERAND_A+2*(NUM_UNITS-1)+`PG_PATH_WRITEBACK] = 1;
    fmap = mask_fmap(f);
    set_bus(100, 100, 5, 5);
    run_engine("loop third bundle", took);
    if (!engine_alive) return;
    check_image("loop third bundle", 0);
    expected = '0;
    expected[1] = reader;
    expect_bundle("third bundle of a loop body", 5, expected, 0);
    expect_bundle("fourth bundle of a loop body", 6, image_in[6], 0);
  endtask

  // alternating mix of core 3, shifts on every shifter below the load-store units and the one of
  // unit 1 faulty: after a bundle with two loads the shifter of a load-store unit, the only free
  // one, cannot take a register write, so the bundle is marked; without the loads before it the
  // same bundle moves its shift there
  task automatic case_write_port();
    fmap_t f = '0;
    bundle_t expected;
    logic [3*MaxUnits-1:0] mix = core_mix(3);
    int free_shifter = -1;
    int took;
    directed_image(3, 3);
    image_in[0][NUM_UNITS-2] = load_word(8, 2);
    image_in[0][NUM_UNITS-1] = load_word(9, 2);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!mix[3*u+`PG_OPS_SHIFT]) continue;
      if (u < NUM_UNITS - 2) image_in[1][u] = slot_word(2, `PG_SHIFT_RI, 0, 0, 20 + u, 1 + u, 3 << 1, `PG_SFN_SHL);
      else if (free_shifter < 0) free_shifter = u;
    end
    image_in[2] = image_in[1];
    f.op[3*1+`PG_OPS_SHIFT] = 1;
    fmap = mask_fmap(f);
    set_bus(100, 100, 5, 5);
    run_engine("write port after two loads", took);
    if (!engine_alive) return;
    check_image("write port after two loads", 0);
    expect_bundle("shifts after two loads", 1, image_in[1], 1);
    expected = image_in[2];
    expected[1] = '0;
    expected[free_shifter] = image_in[2][1];
    expect_bundle("shifts after no load", 2, expected, 0);
  endtask

  int seed = 1;
  int single_runs = 24;
  int multi_runs = 12;

  task automatic random_run(int index, bit multiple);
    fmap_t f = '0;
    int took;
    int core = $urandom_range(NumCores - 1);
    string label = $sformatf("%s run %0d", multiple ? "multi-fault" : "single-fault", index);
    load_image(core, $urandom_range(160, 48), 2);
    if (multiple) begin
      int faults = $urandom_range(5, 2);
      for (int n = 0; n < faults; n++) f = f | one_fault();
    end else f = one_fault();
    fmap = mask_fmap(f);
    random_bus();
    run_engine(label, took, 0, index == 0 && !multiple ? 300 : 0);
    if (!engine_alive) return;
    check_image(label, multiple);
  endtask

  task automatic case_bus_error();
    int took;
    load_image(0, 32, 0);
    fmap = mask_fmap(one_fault());
    error_bundle = 5;
    set_bus(100, 100, 5, 5);
    run_engine("bus error", took, 1);
    error_bundle = -1;
  endtask

  task automatic case_reset();
    int took;
    int wait_cycles = $urandom_range(400, 20);
    fmap_t f = '0;
    cfg = config_of(0);
    f.op[3*0+`PG_OPS_MAC] = 1;
    load_image(0, 200, 0);
    fmap = mask_fmap(f);
    prepare_memories();
    random_bus();
    @(posedge clk);
    start  <= 1'b1;
    target <= 3'(target_core);
    length <= 11'(image_length);
    @(posedge clk);
    start <= 1'b0;
    repeat (wait_cycles) @(posedge clk);
    $display("%0t: reset after %0d cycles of a run", $time, wait_cycles);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_true(busy === 1'b0 && done === 1'b0 && error === 1'b0 && m_req_valid === 1'b0,
                "status or request left over from a reset in mid-run");
    repeat (4) @(posedge clk);
    load_image(1, 64, 2);
    fmap = mask_fmap(one_fault());
    run_engine("run after reset", took);
    if (!engine_alive) return;
    check_image("run after reset", 0);
  endtask

  task automatic case_time();
    int took;
    fmap_t f = '0;
    cfg = config_of(0);
    f.op[3*0+`PG_OPS_MAC] = 1;
    load_image(0, Depth, 0);
    fmap = mask_fmap(f);
    set_bus(100, 100, 5, 5);
    run_engine("1024 bundles", took);
    if (!engine_alive) return;
    check_image("1024 bundles", 0);
    $display(
        "engine time, %0d units: %0d cycles for %0d bundles (limit %0d), ENGINE_CYCLES %0d, marked %0d",
        NUM_UNITS, took, Depth, TimeLimit, cycles, marked);
    if (NUM_UNITS == 6 || NUM_UNITS == 8)
      expect_true(took < TimeLimit, $sformatf(
                  "1024 bundles took %0d cycles at %0d units", took, NUM_UNITS));
  endtask

  task automatic case_known_answer();
    int watchdog = 0;
    @(posedge clk);
    kat_start <= 1'b1;
    @(posedge clk);
    kat_start <= 1'b0;
    while (kat_done !== 1'b1 && watchdog < 4000) begin
      @(posedge clk);
      watchdog++;
    end
    expect_true(kat_done === 1'b1, "known-answer check did not finish");
    @(posedge clk);
    expect_true(kat_pass === 1'b1, "known-answer check failed");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("single=%d", single_runs));
    void'($value$plusargs("multi=%d", multi_runs));
    bus_trace = $test$plusargs("bus_trace");
    start = 1'b0;
    target = '0;
    length = '0;
    kat_start = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    expect_true(busy === 1'b0 && done === 1'b0 && error === 1'b0 && m_req_valid === 1'b0,
                "status after reset");

    case_known_answer();
    case_rotation();
    if (engine_alive && NUM_UNITS >= 4) case_rotation_path();
    if (engine_alive) case_store_pair();
    if (engine_alive) case_unfixable();
    if (engine_alive) case_loop_third();
    if (engine_alive && NUM_UNITS >= 5) case_write_port();
    for (int n = 0; n < single_runs && engine_alive; n++) random_run(n, 0);
    for (int n = 0; n < multi_runs && engine_alive; n++) random_run(n, 1);
    if (engine_alive) case_bus_error();
    if (engine_alive) case_reset();
    if (engine_alive) case_time();

    $display(
        "single faults: %0d bundles needed repair, engine marked %0d, exhaustive search finds none for %0d",
        single_needed, single_marked, single_none);
    $display(
        "multiple faults: %0d bundles needed repair, engine marked %0d (%0d of them with a permutation), exhaustive search finds none for %0d",
        multi_needed, multi_marked, multi_marked_with_solution, multi_none);
    $display(
        "changed bundles: %0d by a move to a NOP slot, %0d by a rotation; illegal bundles %0d, bundles checked without the forwarding rules %0d",
        nop_moves_seen, rotations_seen, illegal_bundles, uncertain_bundles);
    expect_true(!engine_alive || (nop_moves_seen > 0 && rotations_seen > 0 && single_marked > 0),
                "no move to a NOP slot, no rotation or no marked bundle seen");
    $display("engine unit, %0d units, seed %0d: %0d checks, %0d failures", NUM_UNITS, seed, checks,
             failures);
    if (checks == 0) $error("no checks ran");
    if (failures != 0) $error("engine unit test failed");
    $finish;
  end

endmodule
