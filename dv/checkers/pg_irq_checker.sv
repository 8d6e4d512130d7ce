`include "pg_defs.vh"

module pg_irq_checker #(
    parameter int NUM_CORES = 4,
    parameter int IRQ_LINES = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                       11:0] access_beat,
    input logic                               write_enable,
    input logic [             `PG_BUS_DW-1:0] write_data,
    input logic [             `PG_BUS_SW-1:0] write_strobe,
    input logic [              IRQ_LINES-1:0] irq_lines,
    input logic                               event_boot_done,
    input logic                               event_boot_error,
    input logic                               event_tasks_ended,
    input logic [              NUM_CORES-1:0] core_exception,
    input logic [              NUM_CORES-1:0] ecc_uncorrectable,
    input logic [              NUM_CORES-1:0] bus_error,
    input logic [              NUM_CORES-1:0] xfer_event_done,
    input logic [              NUM_CORES-1:0] xfer_event_error,
    input logic [              NUM_CORES-1:0] xfer_chain,
    input logic                               fw_event,
    input logic [              NUM_CORES-1:0] dup_event,
    input logic [                    8*3-1:0] remap_core,
    input logic [              NUM_CORES-1:0] core_running,
    input logic [              NUM_CORES-1:0] irq_offer_valid,
    input logic [NUM_CORES*`PG_IRQ_SRC_W-1:0] irq_offer_source,
    input logic [              NUM_CORES-1:0] irq_take,
    input logic [NUM_CORES*`PG_IRQ_SRC_W-1:0] irq_take_source,
    input logic [                       31:0] pending,
    input logic [                  32*32-1:0] route_words
);

  localparam int SOURCES = 32;
  localparam int SRC_W = `PG_IRQ_SRC_W;
  localparam int LINES = (IRQ_LINES > 16) ? 16 : IRQ_LINES;

  logic [LINES-1:0] line_prev;
  logic [SOURCES-1:0] set;
  logic [SOURCES-1:0] host_clear;
  logic [SOURCES-1:0] take_clear;
  logic [SOURCES-1:0] expected_next;
  logic [SOURCES-1:0] expected_pending;
  logic expected_known;
  logic [SOURCES-1:0] routed[NUM_CORES];
  logic [SOURCES-1:0] eligible[NUM_CORES];
  logic [SOURCES-1:0] pending_past;
  logic [SOURCES-1:0] routed_past1[NUM_CORES];
  logic [SOURCES-1:0] routed_past2[NUM_CORES];
  logic [SOURCES-1:0] routed_past3[NUM_CORES];
  logic [SOURCES-1:0] eligible_past1[NUM_CORES];
  logic [SOURCES-1:0] eligible_past2[NUM_CORES];
  logic [SOURCES-1:0] eligible_past3[NUM_CORES];
  logic [2:0] take_quiet;
  logic [2:0] route_quiet;
  logic [32*32-1:0] route_past;
  logic [SOURCES-1:0] taken;
  logic [SOURCES-1:0] taken_settled;
  logic [NUM_CORES-1:0] offer_past1_valid;
  logic [NUM_CORES-1:0] offer_past2_valid;
  logic [SRC_W-1:0] offer_past1_source[NUM_CORES];
  logic [SRC_W-1:0] offer_past2_source[NUM_CORES];

  logic [SRC_W-1:0] offer_source[NUM_CORES];
  logic [SRC_W-1:0] take_source[NUM_CORES];
  logic [SRC_W-1:0] best[NUM_CORES];

  // events of the specification's source table, from the ports
  always_comb begin
    set = '0;
    for (int line = 0; line < LINES; line++) set[line] = irq_lines[line] && !line_prev[line];
    set[16] = event_boot_done;
    set[17] = event_boot_error;
    set[18] = event_tasks_ended;
    set[19] = |core_exception;
    set[20] = |ecc_uncorrectable;
    set[21] = |bus_error;
    set[22] = fw_event;
    set[23] = |(xfer_event_done & xfer_chain);
    set[24] = |(xfer_event_error & xfer_chain);
    set[25] = |dup_event;

    host_clear = '0;
    if (write_enable && access_beat == 12'h068)
      for (int bit_index = 0; bit_index < SOURCES; bit_index++)
      host_clear[bit_index] = write_data[bit_index] && write_strobe[bit_index/8];

    take_clear = '0;
    for (int core = 0; core < NUM_CORES; core++)
    if (irq_take[core]) take_clear[irq_take_source[SRC_W*core+:SRC_W]] = 1'b1;

    expected_next = (pending & ~(host_clear | take_clear)) | set;
  end

  // sources routed to each running core
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      routed[core] = '0;
      for (int source = 0; source < SOURCES; source++) begin
        int task_index;
        task_index = int'(route_words[32*source+:3]);
        routed[core][source] = route_words[32*source+3] && task_index < NUM_CORES &&
            int'(remap_core[3*task_index+:3]) == core && core_running[core];
      end
      eligible[core] = pending & routed[core];
    end
  end

  // highest priority, lowest source on a tie, by a plain scan
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      int best_priority;
      best_priority = -1;
      best[core] = '0;
      offer_source[core] = irq_offer_source[SRC_W*core+:SRC_W];
      take_source[core] = irq_take_source[SRC_W*core+:SRC_W];
      for (int source = 0; source < SOURCES; source++) begin
        if (eligible[core][source] && int'(route_words[32*source+4+:4]) > best_priority) begin
          best[core] = SRC_W'(source);
          best_priority = int'(route_words[32*source+4+:4]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_prev         <= '0;
      expected_known    <= 1'b0;
      expected_pending  <= '0;
      pending_past      <= '0;
      take_quiet        <= '0;
      route_quiet       <= '0;
      route_past        <= '0;
      taken             <= '0;
      taken_settled     <= '0;
      offer_past1_valid <= '0;
      offer_past2_valid <= '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        routed_past1[core] <= '0;
        routed_past2[core] <= '0;
        routed_past3[core] <= '0;
        eligible_past1[core] <= '0;
        eligible_past2[core] <= '0;
        eligible_past3[core] <= '0;
        offer_past1_source[core] <= '0;
        offer_past2_source[core] <= '0;
      end
    end else begin
      line_prev         <= irq_lines[LINES-1:0];
      expected_known    <= 1'b1;
      expected_pending  <= expected_next;
      pending_past      <= pending;
      take_quiet        <= {take_quiet[1:0], irq_take == '0};
      route_past        <= route_words;
      route_quiet       <= {route_quiet[1:0], route_words == route_past};
      // a take marks the source until an event sets it again, and an event in the take's cycle wins
      taken             <= (taken | take_clear) & ~set;
      taken_settled     <= taken & ~set;
      offer_past1_valid <= irq_offer_valid;
      offer_past2_valid <= offer_past1_valid;
      for (int core = 0; core < NUM_CORES; core++) begin
        routed_past1[core] <= routed[core];
        routed_past2[core] <= routed_past1[core];
        routed_past3[core] <= routed_past2[core];
        eligible_past1[core] <= eligible[core];
        eligible_past2[core] <= eligible_past1[core];
        eligible_past3[core] <= eligible_past2[core];
        offer_past1_source[core] <= offer_source[core];
        offer_past2_source[core] <= offer_past1_source[core];
      end
    end
  end

  // pending bits: set by their event, cleared only by a take or a host clear, an event winning
  assert property (@(posedge clk) disable iff (!rst_n) expected_known |-> pending == expected_pending)
  else $error("interrupts: IRQ_PENDING 0x%08h, expected 0x%08h", pending, expected_pending);

  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~32'h03FF_FFFF) == '0)
  else $error("interrupts: a source that has no event is pending (0x%08h)", pending);

  // a source is taken once for each time it is set, also across a remap
  assert property (@(posedge clk) disable iff (!rst_n) (take_clear & taken) == '0)
  else $error("interrupts: sources 0x%08h taken twice for one event", $sampled(take_clear & taken));

  for (genvar gk = 0; gk < NUM_CORES; gk++) begin : g_core
    // an offer names a source that was pending, enabled and routed to this running core
    // one and two cycles before, the two stages of the selection
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_offer_valid[gk] |-> pending_past[offer_source[gk]] && routed_past2[gk][offer_source[gk]])
    else
      $error(
          "interrupts: core %0d offered source %0d, not pending and routed to it",
          gk,
          offer_source[gk]
      );

    // one cycle after its take is seen a source may still be offered, never later
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_offer_valid[gk] |-> !taken_settled[offer_source[gk]])
    else
      $error(
          "interrupts: core %0d offered source %0d again after its take with no new event",
          gk,
          offer_source[gk]
      );

    // the latency bound: routes and eligible sources held for three cycles with no take give
    // an offer of the best of them, unless a core that lost it to a remap takes it in this cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        (route_words == route_past) && (route_quiet == 3'b111) && (routed[gk] == routed_past1[gk]) && (routed[gk] == routed_past2[gk]) &&
        (routed[gk] == routed_past3[gk]) && (eligible[gk] == eligible_past1[gk]) &&
        (eligible[gk] == eligible_past2[gk]) && (eligible[gk] == eligible_past3[gk]) &&
        (eligible[gk] != '0) && (take_quiet == 3'b111) && !take_clear[best[gk]] |->
        irq_offer_valid[gk] && (offer_source[gk] == best[gk]))
    else
      $error(
          "interrupts: core %0d not offered source %0d within the bound (valid %b, source %0d)",
          gk,
          best[gk],
          irq_offer_valid[gk],
          offer_source[gk]
      );

    // the core registers the offer at its input and signals the take a cycle after the
    // boundary, so a take is of the offer two cycles before
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_take[gk] |-> offer_past2_valid[gk] && (offer_past2_source[gk] == take_source[gk]))
    else $error("interrupts: core %0d took source %0d, not offered", gk, take_source[gk]);

    // a source is offered to one core at a time, and taken by one core in a cycle
    for (genvar go = gk + 1; go < NUM_CORES; go++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
          !(irq_offer_valid[gk] && irq_offer_valid[go] && (offer_source[gk] == offer_source[go])))
      else $error("interrupts: source %0d offered to cores %0d and %0d", offer_source[gk], gk, go);

      assert property (@(posedge clk) disable iff (!rst_n)
          !(irq_take[gk] && irq_take[go] && (take_source[gk] == take_source[go])))
      else $error("interrupts: source %0d taken by cores %0d and %0d", take_source[gk], gk, go);
    end

    cover property (@(posedge clk) disable iff (!rst_n) irq_offer_valid[gk]);
    cover property (@(posedge clk) disable iff (!rst_n) irq_take[gk]);
  end

  cover property (@(posedge clk) disable iff (!rst_n) (set & take_clear) != '0);
  cover property (@(posedge clk) disable iff (!rst_n) (host_clear & pending) != '0);

  wire unused_inputs = ^{write_data, write_strobe, irq_lines};

endmodule

bind pg_irq pg_irq_checker #(
    .NUM_CORES(NUM_CORES),
    .IRQ_LINES(IRQ_LINES)
) u_pg_irq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .access_beat      (access_beat),
    .write_enable     (write_enable),
    .write_data       (write_data),
    .write_strobe     (write_strobe),
    .irq_lines        (irq_lines),
    .event_boot_done  (event_boot_done),
    .event_boot_error (event_boot_error),
    .event_tasks_ended(event_tasks_ended),
    .core_exception   (core_exception),
    .ecc_uncorrectable(ecc_uncorrectable),
    .bus_error        (bus_error),
    .xfer_event_done  (xfer_event_done),
    .xfer_event_error (xfer_event_error),
    .xfer_chain       (xfer_chain),
    .fw_event         (fw_event),
    .dup_event        (dup_event),
    .remap_core       (remap_core),
    .core_running     (core_running),
    .irq_offer_valid  (irq_offer_valid),
    .irq_offer_source (irq_offer_source),
    .irq_take         (irq_take),
    .irq_take_source  (irq_take_source),
    .pending          (pending_reg),
    .route_words      (route_words)
);
