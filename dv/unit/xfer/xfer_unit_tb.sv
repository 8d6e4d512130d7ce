`include "pg_defs.vh"

module xfer_unit_tb;

  localparam int FifoDepth = 32;
  localparam int CycleLimit = 20000;
  localparam logic [31:0] SourceBase = 32'h4000_0000;
  localparam logic [31:0] DestBase = 32'h1000_0000;
  localparam logic [31:0] DescBase = 32'h4800_0000;
  localparam int AbortBound = FifoDepth + 2;

  typedef logic [`PG_BUS_AW-5:0] beat_t;
  typedef logic [`PG_BUS_DW-1:0] data_t;

  typedef struct {
    bit write;
    beat_t beat;
    int beats;
    longint due;
    logic [1:0] err;
  } pending_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  logic [`PG_BUS_AW-1:0] chain_descriptor;
  logic chain_start;
  logic direct_valid;
  logic direct_ready;
  logic [`PG_BUS_AW-1:0] direct_source;
  logic [`PG_BUS_AW-1:0] direct_destination;
  logic [31:0] direct_length;
  logic abort;
  logic status_busy;
  logic status_done;
  logic status_error;
  logic status_aborted;
  logic [1:0] status_code;
  logic [`PG_BUS_AW-1:0] error_address;
  logic event_done;
  logic event_error;
  logic event_aborted;
  logic chain_mode;

  logic m_req_valid;
  logic m_req_ready;
  logic [`PG_BUS_AW-1:0] m_req_addr;
  logic m_req_write;
  logic [`PG_BUS_LEN_W-1:0] m_req_len;
  logic m_req_last;
  data_t m_req_wdata;
  logic [`PG_BUS_SW-1:0] m_req_wstrb;
  logic m_rsp_valid;
  logic m_rsp_ready;
  data_t m_rsp_rdata;
  logic [1:0] m_rsp_err;
  logic m_rsp_last;

  // target behaviour
  int ready_percent;
  int delay_max;
  beat_t error_beat;
  bit error_armed;

  data_t memory[beat_t];
  pending_t pending[$];
  int response_index;

  // what the abort may still do
  longint abort_sent;
  bit beat_held;
  int strobed_after_abort;
  int new_after_abort;
  int aborted_events;
  int done_events;
  int error_events;
  longint last_response;
  longint aborted_at;
  int bursts_started;
  bit burst_open;

  pg_xfer #(
      .FIFO_DEPTH(FifoDepth)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .chain_descriptor  (chain_descriptor),
      .chain_start       (chain_start),
      .direct_valid      (direct_valid),
      .direct_ready      (direct_ready),
      .direct_source     (direct_source),
      .direct_destination(direct_destination),
      .direct_length     (direct_length),
      .abort             (abort),
      .status_busy       (status_busy),
      .status_done       (status_done),
      .status_error      (status_error),
      .status_aborted    (status_aborted),
      .status_code       (status_code),
      .error_address     (error_address),
      .event_done        (event_done),
      .event_error       (event_error),
      .event_aborted     (event_aborted),
      .chain_mode        (chain_mode),
      .m_req_valid       (m_req_valid),
      .m_req_ready       (m_req_ready),
      .m_req_addr        (m_req_addr),
      .m_req_write       (m_req_write),
      .m_req_len         (m_req_len),
      .m_req_last        (m_req_last),
      .m_req_wdata       (m_req_wdata),
      .m_req_wstrb       (m_req_wstrb),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_rdata       (m_rsp_rdata),
      .m_rsp_err         (m_rsp_err),
      .m_rsp_last        (m_rsp_last)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // cycle watchdog of the whole run
  always @(posedge clk) begin
    if (cycle > 40 * CycleLimit) $fatal(1, "xfer unit: cycle watchdog at %0d", cycle);
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%0d: %s", cycle, message);
    end
  endtask

  // memory content that no transfer wrote
  function automatic data_t initial_value(beat_t beat);
    return {4{32'h5A00_0000 ^ 32'(beat) * 32'h9E37_79B9}};
  endfunction

  function automatic data_t read_beat(beat_t beat);
    if (memory.exists(beat)) return memory[beat];
    return initial_value(beat);
  endfunction

  function automatic data_t source_value(beat_t beat);
    return {32'(beat), 32'hC0DE_0000 | 32'(beat[7:0]), ~32'(beat), 32'h1234_5678 ^ 32'(beat)};
  endfunction

  // bus target: random ready, in-order answers after a random delay
  always @(posedge clk) begin
    if (!rst_n) begin
      m_req_ready <= 1'b0;
      pending.delete();
      response_index <= 0;
      burst_open <= 1'b0;
    end else begin
      m_req_ready <= ($urandom_range(99) < ready_percent);

      if (m_req_valid && m_req_ready) begin
        if (m_req_write) begin
          data_t merged;
          merged = read_beat(m_req_addr[`PG_BUS_AW-1:4]);
          for (int lane = 0; lane < `PG_BUS_SW; lane++)
          if (m_req_wstrb[lane]) merged[8*lane+:8] = m_req_wdata[8*lane+:8];
          if (m_req_wstrb != '0) memory[m_req_addr[`PG_BUS_AW-1:4]] = merged;
          if (m_req_last) begin
            pending_t answer;
            answer.write = 1'b1;
            answer.beat  = m_req_addr[`PG_BUS_AW-1:4];
            answer.beats = 1;
            answer.due   = cycle + $urandom_range(delay_max);
            answer.err   = `PG_RSP_OKAY;
            pending.push_back(answer);
          end
          burst_open <= !m_req_last;
        end else begin
          pending_t answer;
          answer.write = 1'b0;
          answer.beat  = m_req_addr[`PG_BUS_AW-1:4];
          answer.beats = int'(m_req_len) + 1;
          answer.due   = cycle + $urandom_range(delay_max);
          answer.err   = `PG_RSP_OKAY;
          pending.push_back(answer);
        end

        if (m_req_write && !burst_open && !m_req_last) bursts_started++;

        // after an abort only the beat that waited for ready and the rest of its burst may go out
        if (abort_sent >= 0 && cycle > abort_sent) begin
          if (beat_held) beat_held = 1'b0;
          else begin
            if (!(m_req_write && burst_open)) new_after_abort++;
            if (m_req_wstrb != '0) strobed_after_abort++;
          end
        end
      end

      // the abort as the controller samples it, after this cycle's beat
      if (abort) begin
        abort_sent = cycle;
        beat_held  = m_req_valid && !m_req_ready;
      end

      if (m_rsp_valid && m_rsp_ready) begin
        last_response = cycle;
        if (response_index + 1 == pending[0].beats) begin
          void'(pending.pop_front());
          response_index <= 0;
        end else begin
          response_index <= response_index + 1;
        end
      end
    end
  end

  always @(*) begin
    m_rsp_valid = 1'b0;
    m_rsp_rdata = '0;
    m_rsp_err   = `PG_RSP_OKAY;
    m_rsp_last  = 1'b0;
    if (rst_n && pending.size() > 0 && pending[0].due <= cycle) begin
      beat_t beat;
      beat = pending[0].beat + beat_t'(response_index);
      m_rsp_valid = 1'b1;
      m_rsp_last = pending[0].write || (response_index + 1 == pending[0].beats);
      if (!pending[0].write) begin
        m_rsp_rdata = read_beat(beat);
        if (error_armed && beat == error_beat) m_rsp_err = `PG_RSP_SLVERR;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (event_aborted) begin
        aborted_events++;
        aborted_at = cycle;
      end
      if (event_done) done_events++;
      if (event_error) error_events++;
    end
  end

  // scenario helpers
  task automatic fill_source(logic [31:0] source, int bytes);
    for (int index = 0; index < bytes / 16; index++) begin
      beat_t beat;
      beat = source[`PG_BUS_AW-1:4] + beat_t'(index);
      memory[beat] = source_value(beat);
    end
  endtask

  task automatic clear_counters();
    abort_sent = -1;
    beat_held = 1'b0;
    strobed_after_abort = 0;
    new_after_abort = 0;
    aborted_events = 0;
    done_events = 0;
    error_events = 0;
    last_response = -1;
    aborted_at = -1;
    bursts_started = 0;
  endtask

  task automatic start_move(logic [31:0] source, logic [31:0] destination, int bytes);
    direct_source <= source;
    direct_destination <= destination;
    direct_length <= bytes;
    direct_valid <= 1'b1;
    do @(posedge clk); while (!direct_ready);
    direct_valid <= 1'b0;
  endtask

  // one-cycle abort from a register, as the coordinator sends it
  task automatic send_abort();
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
  endtask

  // wait until a counter of events passes zero
  task automatic wait_for(ref int count, input string what);
    longint limit;
    limit = cycle + CycleLimit;
    while (count == 0 && cycle < limit) @(posedge clk);
    check(count > 0, $sformatf("no %s within %0d cycles", what, CycleLimit));
    @(posedge clk);
  endtask

  task automatic wait_idle();
    longint limit;
    limit = cycle + CycleLimit;
    while ((status_busy || pending.size() > 0) && cycle < limit) @(posedge clk);
    check(!status_busy && pending.size() == 0, "controller still busy at the cycle limit");
    repeat (3) @(posedge clk);
  endtask

  // destination beats that hold neither their old value nor the right copy
  function automatic int check_partial(logic [31:0] source, logic [31:0] destination, int bytes,
                                       output int copied);
    int wrong;
    wrong  = 0;
    copied = 0;
    for (int index = 0; index < bytes / 16; index++) begin
      beat_t from;
      beat_t to;
      from = source[`PG_BUS_AW-1:4] + beat_t'(index);
      to   = destination[`PG_BUS_AW-1:4] + beat_t'(index);
      if (read_beat(to) === source_value(from)) copied++;
      else if (read_beat(to) !== initial_value(to)) wrong++;
    end
    return wrong;
  endfunction

  task automatic expect_status(bit busy, bit done, bit error, bit aborted, logic [1:0] code,
                               string when);
    check(
        {status_busy, status_done, status_error, status_aborted, status_code} ==
          {busy, done, error, aborted, code},
        $sformatf(
        "%s: STATUS BUSY %0d DONE %0d ERROR %0d ABORTED %0d CODE %0d, expected %0d %0d %0d %0d %0d",
        when,
        status_busy,
        status_done,
        status_error,
        status_aborted,
        status_code,
        busy,
        done,
        error,
        aborted,
        code
        ));
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    abort = 1'b0;
    chain_start = 1'b0;
    chain_descriptor = '0;
    direct_valid = 1'b0;
    direct_source = '0;
    direct_destination = '0;
    direct_length = '0;
    ready_percent = 60;
    delay_max = 12;
    error_armed = 1'b0;
    error_beat = '0;
    memory.delete();
    clear_counters();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // a whole move under backpressure, as reference for the aborted ones
  task automatic scenario_move();
    logic [31:0] destination;
    int copied;
    $display("scenario: move of 1 KB under backpressure");
    destination = DestBase + 32'h100;
    clear_counters();
    fill_source(SourceBase, 1024);
    start_move(SourceBase, destination, 1024);
    wait_for(done_events, "done event");
    wait_idle();
    check(check_partial(SourceBase, destination, 1024, copied) == 0 && copied == 64,
          "destination differs from the source");
    expect_status(0, 1, 0, 0, `PG_RSP_OKAY, "after the move");
    check(done_events == 1 && aborted_events == 0, "events of the move");
  endtask

  // abort as soon as a write burst has sent its first beat and not its last
  task automatic scenario_abort_burst(int percent);
    logic [31:0] source;
    logic [31:0] destination;
    longint limit;
    int copied;
    $display("scenario: abort with a write burst half sent, target ready %0d%% of cycles", percent);
    source = SourceBase + 32'h1_0000;
    destination = DestBase + 32'h2000;
    clear_counters();
    ready_percent = percent;
    fill_source(source, 2048);
    start_move(source, destination, 2048);
    limit = cycle + CycleLimit;
    while (bursts_started == 0 && cycle < limit) @(posedge clk);
    check(bursts_started > 0, "no write burst of more than one beat started");
    send_abort();
    wait_for(aborted_events, "abort answer");
    wait_idle();
    check(aborted_at - last_response <= AbortBound, $sformatf(
          "abort answered %0d cycles after the last response", aborted_at - last_response));
    check(new_after_abort == 0, $sformatf("%0d new requests after the abort", new_after_abort));
    check(strobed_after_abort == 0, $sformatf(
          "%0d write beats with strobes set after the abort", strobed_after_abort));
    check(check_partial(source, destination, 2048, copied) == 0,
          "a destination beat holds neither value");
    check(copied > 0 && copied < 128, $sformatf("%0d of 128 beats copied, expected a part", copied
          ));
    expect_status(0, 0, 0, 1, `PG_RSP_OKAY, "after the abort");
    check(aborted_events == 1 && done_events == 0 && error_events == 0, $sformatf(
          "events: %0d aborted, %0d done, %0d error", aborted_events, done_events, error_events));
    ready_percent = 60;
  endtask

  // abort while reads wait for slow answers: the data is dropped and nothing is written
  task automatic scenario_abort_reads();
    logic [31:0] source;
    logic [31:0] destination;
    int copied;
    $display("scenario: abort with reads outstanding and slow answers");
    source = SourceBase + 32'h2_0000;
    destination = DestBase + 32'h6000;
    clear_counters();
    delay_max = 60;
    fill_source(source, 4096);
    start_move(source, destination, 4096);
    while (pending.size() < 2) @(posedge clk);
    send_abort();
    wait_for(aborted_events, "abort answer");
    wait_idle();
    check(new_after_abort == 0, $sformatf("%0d new requests after the abort", new_after_abort));
    check(strobed_after_abort == 0, "write beats with strobes set after the abort");
    check(check_partial(source, destination, 4096, copied) == 0,
          "a destination beat holds neither value");
    expect_status(0, 0, 0, 1, `PG_RSP_OKAY, "after the abort");
    delay_max = 12;
  endtask

  // aborts a few cycles after the start, while reads are issued back to back
  task automatic scenario_abort_early();
    logic [31:0] source;
    int copied;
    $display("scenario: aborts 0 to 11 cycles after the start, target always ready");
    source = SourceBase + 32'h5_0000;
    ready_percent = 100;
    fill_source(source, 4096);
    for (int offset = 0; offset < 12; offset++) begin
      logic [31:0] destination;
      destination = DestBase + 32'h1_0000 * (offset + 1);
      clear_counters();
      start_move(source, destination, 4096);
      repeat (offset) @(posedge clk);
      send_abort();
      wait_for(aborted_events, "abort answer");
      wait_idle();
      check(new_after_abort == 0, $sformatf(
            "abort %0d cycles after the start: %0d new requests after it", offset, new_after_abort
            ));
      check(strobed_after_abort == 0, "write beats with strobes set after the abort");
      check(check_partial(source, destination, 4096, copied) == 0,
            "a destination beat holds neither value");
      expect_status(0, 0, 0, 1, `PG_RSP_OKAY, "after the abort");
    end
    ready_percent = 60;
  endtask

  // the descriptor of a chain is still owed when the abort comes
  task automatic scenario_abort_descriptor();
    beat_t beat;
    $display("scenario: abort while a chain's descriptor read is owed");
    clear_counters();
    delay_max = 40;
    beat = DescBase[`PG_BUS_AW-1:4];
    memory[beat] = {32'd0, 32'd256, DestBase + 32'h9000, SourceBase};
    chain_descriptor <= DescBase;
    chain_start <= 1'b1;
    @(posedge clk);
    chain_start <= 1'b0;
    while (pending.size() == 0) @(posedge clk);
    send_abort();
    wait_for(aborted_events, "abort answer");
    wait_idle();
    check(new_after_abort == 0, "a move started after the abort");
    expect_status(0, 0, 0, 1, `PG_RSP_OKAY, "after the abort");
    delay_max = 12;
  endtask

  // an idle controller answers at once and keeps its status, ERR_ADDR survives an abort
  task automatic scenario_idle_and_error();
    logic [31:0] source;
    logic [`PG_BUS_AW-1:0] kept_address;
    $display("scenario: abort of an idle controller, ERR_ADDR kept over an abort");
    source = SourceBase + 32'h3_0000;
    clear_counters();
    fill_source(source, 512);
    error_beat  = source[`PG_BUS_AW-1:4] + beat_t'(5);
    error_armed = 1'b1;
    start_move(source, DestBase + 32'hA000, 512);
    wait_for(error_events, "error event");
    wait_idle();
    error_armed = 1'b0;
    expect_status(0, 0, 1, 0, `PG_RSP_SLVERR, "after the failing move");
    kept_address = error_address;
    check(kept_address == source + 32'h50, $sformatf(
          "ERR_ADDR 0x%h, expected 0x%h", kept_address, source + 32'h50));

    clear_counters();
    send_abort();
    repeat (3) @(posedge clk);
    check(aborted_events == 1 && aborted_at == abort_sent + 1, $sformatf(
          "idle controller answered %0d aborts, at %0d for the abort at %0d",
          aborted_events,
          aborted_at,
          abort_sent
          ));
    expect_status(0, 0, 1, 0, `PG_RSP_SLVERR, "after an abort of the idle controller");

    clear_counters();
    start_move(source, DestBase + 32'hB000, 512);
    repeat (6) @(posedge clk);
    send_abort();
    wait_for(aborted_events, "abort answer");
    wait_idle();
    expect_status(0, 0, 0, 1, `PG_RSP_OKAY, "after the abort");
    check(error_address == kept_address, "ERR_ADDR changed by the abort");
  endtask

  // a move after an abort starts from an empty buffer, and START clears ABORTED
  task automatic scenario_after_abort();
    logic [31:0] source;
    logic [31:0] destination;
    int copied;
    $display("scenario: move after an abort");
    source = SourceBase + 32'h4_0000;
    destination = DestBase + 32'hC000;
    clear_counters();
    fill_source(source, 1024);
    start_move(source, destination, 1024);
    @(posedge clk);
    expect_status(1, 0, 0, 0, `PG_RSP_OKAY, "after the start");
    wait_for(done_events, "done event");
    wait_idle();
    check(check_partial(source, destination, 1024, copied) == 0 && copied == 64,
          "destination differs from the source");
    expect_status(0, 1, 0, 0, `PG_RSP_OKAY, "after the move");
  endtask

  initial begin
    int seed;
    errors = 0;
    abort_sent = -1;
    beat_held = 1'b0;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    reset_all();
    scenario_move();
    scenario_abort_burst(60);
    scenario_abort_burst(15);
    scenario_after_abort();
    scenario_abort_reads();
    scenario_after_abort();
    scenario_abort_early();
    scenario_after_abort();
    scenario_abort_descriptor();
    scenario_idle_and_error();
    scenario_after_abort();
    if (errors == 0) $display("xfer unit: PASS, %0d cycles", cycle);
    else $error("xfer unit: %0d errors", errors);
    $finish;
  end

endmodule
