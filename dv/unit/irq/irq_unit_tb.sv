`include "pg_defs.vh"

module irq_unit_tb #(
    parameter int NUM_CORES = 4
);

  localparam int Cycles = 200000;
  localparam int IrqLines = 16;
  localparam int SrcW = `PG_IRQ_SRC_W;
  localparam int MaskMin = 5;

  logic clk;
  logic rst_n;
  int errors;

  logic [11:0] access_beat;
  logic write_enable;
  logic [`PG_BUS_DW-1:0] write_data;
  logic [`PG_BUS_SW-1:0] write_strobe;
  logic [`PG_BUS_DW-1:0] read_data;
  logic [`PG_IRQ_STATUS_W-1:0] status_bits;
  logic [`PG_IRQ_STATUS_W-1:0] enable_bits;
  logic [IrqLines-1:0] irq_lines;
  logic event_boot_done;
  logic event_boot_error;
  logic event_tasks_ended;
  logic fw_event;
  logic [NUM_CORES-1:0] core_exception;
  logic [NUM_CORES-1:0] ecc_uncorrectable;
  logic [NUM_CORES-1:0] bus_error;
  logic [NUM_CORES-1:0] xfer_event_done;
  logic [NUM_CORES-1:0] xfer_event_error;
  logic [NUM_CORES-1:0] xfer_chain;
  logic [NUM_CORES-1:0] dup_event;
  logic [8*3-1:0] remap_core;
  logic [NUM_CORES-1:0] core_running;
  logic [NUM_CORES-1:0] offer_valid;
  logic [NUM_CORES*SrcW-1:0] offer_source;
  logic [NUM_CORES-1:0] take;
  logic [NUM_CORES*SrcW-1:0] take_source;
  logic irq_host;

  // shadows of the register views
  logic [7:0] route_shadow[32];
  logic [`PG_IRQ_STATUS_W-1:0] status_shadow;
  logic [`PG_IRQ_STATUS_W-1:0] enable_shadow;
  logic host_shadow;

  int mask_count[NUM_CORES];
  logic [NUM_CORES-1:0] offer_seen_valid;
  logic [NUM_CORES*SrcW-1:0] offer_seen_source;
  int offers;
  int takes;
  int takes_by_source[32];
  int reads;

  pg_irq #(
      .NUM_CORES(NUM_CORES),
      .IRQ_LINES(IrqLines)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_beat      (access_beat),
      .write_enable     (write_enable),
      .write_data       (write_data),
      .write_strobe     (write_strobe),
      .read_data        (read_data),
      .status_bits      (status_bits),
      .enable_bits      (enable_bits),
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
      .irq_offer_valid  (offer_valid),
      .irq_offer_source (offer_source),
      .irq_take         (take),
      .irq_take_source  (take_source),
      .irq_host         (irq_host)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  function automatic logic [NUM_CORES-1:0] sometimes(int one_in);
    return ($urandom_range(0, one_in - 1) == 0) ? NUM_CORES'($urandom) : '0;
  endfunction

  // IRQ_STATUS and IRQ_ENABLE of the specification, events winning over a clear
  always_ff @(posedge clk) begin
    logic [`PG_IRQ_STATUS_W-1:0] set;
    logic [`PG_IRQ_STATUS_W-1:0] clear;
    if (!rst_n) begin
      status_shadow <= '0;
      enable_shadow <= '0;
      host_shadow   <= 1'b0;
      for (int source = 0; source < 32; source++) route_shadow[source] <= '0;
    end else begin
      set = {
        |dup_event,
        fw_event,
        (|bus_error) || (|xfer_event_error),
        |ecc_uncorrectable,
        |core_exception,
        event_tasks_ended,
        event_boot_error,
        event_boot_done
      };
      clear = (write_enable && access_beat == 12'h001 && write_strobe[0]) ? write_data[7:0] : '0;
      status_shadow <= (status_shadow & ~clear) | set;
      host_shadow   <= |(status_shadow & enable_shadow);
      if (write_enable && access_beat == 12'h001 && write_strobe[4])
        enable_shadow <= write_data[39:32];
      for (int source = 0; source < 32; source++)
      if (write_enable && access_beat == 12'h060 + 12'(source / 4) && write_strobe[4*(source%4)])
        route_shadow[source] <= write_data[32*(source%4)+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= 0;
    end else begin
      check(status_bits == status_shadow, $sformatf(
            "IRQ_STATUS 0x%02h, expected 0x%02h", status_bits, status_shadow));
      check(enable_bits == enable_shadow, $sformatf(
            "IRQ_ENABLE 0x%02h, expected 0x%02h", enable_bits, enable_shadow));
      check(irq_host == host_shadow, $sformatf("irq_host %b, expected %b", irq_host, host_shadow));
      if (!write_enable && access_beat[11:3] == 9'h00C) begin
        reads <= reads + 1;
        for (int lane = 0; lane < 4; lane++)
        check(read_data[32*lane+:32] == {24'd0, route_shadow[4*access_beat[2:0]+lane]}, $sformatf(
              "IRQ_ROUTE_%0d reads 0x%08h, expected 0x%02h",
              4 * access_beat[2:0] + lane,
              read_data[32*lane+:32],
              route_shadow[4*access_beat[2:0]+lane]
              ));
      end
      if (!write_enable && access_beat == 12'h068)
        check(read_data == {96'd0, dut.pending_reg}, "IRQ_PENDING beat");
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    offers = 0;
    takes = 0;
    rst_n = 1'b0;
    access_beat = '0;
    write_enable = 1'b0;
    write_data = '0;
    write_strobe = '0;
    irq_lines = '0;
    {event_boot_done, event_boot_error, event_tasks_ended, fw_event} = '0;
    {core_exception, ecc_uncorrectable, bus_error, xfer_event_done, xfer_event_error, xfer_chain} = '0;
    dup_event = '0;
    for (int task_index = 0; task_index < 8; task_index++)
    remap_core[3*task_index+:3] = 3'(task_index);
    core_running = '1;
    take = '0;
    take_source = '0;
    offer_seen_valid = '0;
    offer_seen_source = '0;
    for (int core = 0; core < NUM_CORES; core++) mask_count[core] = 0;
    for (int source = 0; source < 32; source++) takes_by_source[source] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);

      // register accesses: routes, IRQ_PENDING, IRQ_STATUS and IRQ_ENABLE, and reads
      write_enable <= 1'b0;
      access_beat  <= 12'h060 + 12'($urandom_range(0, 8));
      if ($urandom_range(0, 15) == 0) begin
        automatic int target = $urandom_range(0, 9);
        write_enable <= 1'b1;
        write_strobe <= 16'($urandom);
        write_data   <= {$urandom, $urandom, $urandom, $urandom};
        access_beat  <= (target < 8) ? 12'h060 + 12'(target) : ((target == 8) ? 12'h068 : 12'h001);
      end

      if ($urandom_range(0, 3) == 0) irq_lines <= IrqLines'($urandom);
      event_boot_done   <= $urandom_range(0, 40) == 0;
      event_boot_error  <= $urandom_range(0, 40) == 0;
      event_tasks_ended <= $urandom_range(0, 40) == 0;
      fw_event          <= $urandom_range(0, 40) == 0;
      core_exception    <= sometimes(20);
      ecc_uncorrectable <= sometimes(20);
      bus_error         <= sometimes(20);
      xfer_event_done   <= sometimes(20);
      xfer_event_error  <= sometimes(20);
      xfer_chain        <= NUM_CORES'($urandom);
      dup_event         <= sometimes(20);
      if ($urandom_range(0, 20) == 0) remap_core[3*$urandom_range(0, 7)+:3] <= 3'($urandom);
      if ($urandom_range(0, 50) == 0)
        core_running[$urandom_range(0, NUM_CORES-1)] <= $urandom_range(0, 3) != 0;

      // each core registers the offer at its input, as the core does, takes a registered offer
      // while running and unmasked, so its take comes two cycles after the offer, and then masks
      // itself a while
      for (int core = 0; core < NUM_CORES; core++) begin
        take[core] <= 1'b0;
        if (mask_count[core] > 0) mask_count[core]--;
        if (offer_valid[core]) offers++;
        if (offer_seen_valid[core] && mask_count[core] == 0 && core_running[core] &&
            $urandom_range(0, 2) == 0) begin
          take[core] <= 1'b1;
          take_source[SrcW*core+:SrcW] <= offer_seen_source[SrcW*core+:SrcW];
          mask_count[core] = MaskMin + $urandom_range(0, 20);
          takes++;
          takes_by_source[offer_seen_source[SrcW*core+:SrcW]]++;
        end
        offer_seen_valid[core] = offer_valid[core];
        offer_seen_source[SrcW*core+:SrcW] = offer_source[SrcW*core+:SrcW];
      end
    end

    // every source that can become pending was taken, none of the others
    for (int source = 0; source < 32; source++) begin
      automatic bit can_pend = (source < IrqLines) || (source >= 16 && source <= 25);
      check(can_pend ? takes_by_source[source] > 0 : takes_by_source[source] == 0, $sformatf(
            "source %0d taken %0d times", source, takes_by_source[source]));
    end
    check(reads > 1000, $sformatf("only %0d route reads", reads));
    $display("irq unit, %0d cores: %0d offer cycles, %0d takes, %0d route reads, %0d errors",
             NUM_CORES, offers, takes, reads, errors);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end

endmodule
