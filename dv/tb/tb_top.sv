`timescale 1ns / 1ps
`include "pg_defs.vh"

`ifndef PG_NUM_CORES
`define PG_NUM_CORES 4
`endif
`ifndef PG_NUM_UNITS
`define PG_NUM_UNITS 6
`endif
`ifndef PG_NUM_REGS
`define PG_NUM_REGS 64
`endif
`ifndef PG_UNIT_OPS_HEX
`define PG_UNIT_OPS_HEX 0
`endif

module tb_top;
  import pg_isa_pkg::*;
  import pg_model_pkg::*;
  import pg_tb_pkg::*;
  import pg_scoreboard_pkg::*;
  import pg_test_pkg::*;

  localparam int NUM_CORES = `PG_NUM_CORES;
  localparam int NUM_UNITS = `PG_NUM_UNITS;
  localparam int NUM_REGS = `PG_NUM_REGS;
  localparam int IRQ_LINES = 16;
  localparam int OPS_W = NUM_CORES * NUM_UNITS * `PG_OPS_W;
  localparam bit [OPS_W-1:0] UNIT_OPS = 'h `PG_UNIT_OPS_HEX;
  localparam bit [191:0] UNIT_OPS_WIDE = 192'(UNIT_OPS);

  // clock, reset and straps
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic boot_auto = 1'b0;
  logic [31:0] boot_table_addr = 32'h0;
  logic [IRQ_LINES-1:0] irq_in = '0;
  wire irq_host;

  always #1.25 clk = ~clk;

  // host port
  wire        axil_awvalid;
  wire        axil_awready;
  wire [31:0] axil_awaddr;
  wire [2:0]  axil_awprot;
  wire        axil_wvalid;
  wire        axil_wready;
  wire [31:0] axil_wdata;
  wire [3:0]  axil_wstrb;
  wire        axil_bvalid;
  wire        axil_bready;
  wire [1:0]  axil_bresp;
  wire        axil_arvalid;
  wire        axil_arready;
  wire [31:0] axil_araddr;
  wire [2:0]  axil_arprot;
  wire        axil_rvalid;
  wire        axil_rready;
  wire [31:0] axil_rdata;
  wire [1:0]  axil_rresp;

  // memory port
  wire [4:0]   axi_awid;
  wire [31:0]  axi_awaddr;
  wire [7:0]   axi_awlen;
  wire [2:0]   axi_awsize;
  wire [1:0]   axi_awburst;
  wire         axi_awlock;
  wire [3:0]   axi_awcache;
  wire [2:0]   axi_awprot;
  wire         axi_awvalid;
  wire         axi_awready;
  wire [127:0] axi_wdata;
  wire [15:0]  axi_wstrb;
  wire         axi_wlast;
  wire         axi_wvalid;
  wire         axi_wready;
  wire [4:0]   axi_bid;
  wire [1:0]   axi_bresp;
  wire         axi_bvalid;
  wire         axi_bready;
  wire [4:0]   axi_arid;
  wire [31:0]  axi_araddr;
  wire [7:0]   axi_arlen;
  wire [2:0]   axi_arsize;
  wire [1:0]   axi_arburst;
  wire         axi_arlock;
  wire [3:0]   axi_arcache;
  wire [2:0]   axi_arprot;
  wire         axi_arvalid;
  wire         axi_arready;
  wire [4:0]   axi_rid;
  wire [127:0] axi_rdata;
  wire [1:0]   axi_rresp;
  wire         axi_rlast;
  wire         axi_rvalid;
  wire         axi_rready;

  // debug port
  wire jtag_tck;
  wire jtag_tms;
  wire jtag_tdi;
  wire jtag_tdo;
  wire jtag_trst_n;

  // the synthesized netlist has its parameters built in
`ifdef PG_GATE_LEVEL
  pg_cluster dut (
`else
  pg_cluster #(
      .NUM_CORES(NUM_CORES),
      .NUM_UNITS(NUM_UNITS),
      .NUM_REGS(NUM_REGS),
      .UNIT_OPS(UNIT_OPS),
      .IRQ_LINES(IRQ_LINES)
  ) dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr(axil_awaddr),
      .s_axil_awprot(axil_awprot),
      .s_axil_wvalid(axil_wvalid),
      .s_axil_wready(axil_wready),
      .s_axil_wdata(axil_wdata),
      .s_axil_wstrb(axil_wstrb),
      .s_axil_bvalid(axil_bvalid),
      .s_axil_bready(axil_bready),
      .s_axil_bresp(axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr(axil_araddr),
      .s_axil_arprot(axil_arprot),
      .s_axil_rvalid(axil_rvalid),
      .s_axil_rready(axil_rready),
      .s_axil_rdata(axil_rdata),
      .s_axil_rresp(axil_rresp),
      .m_axi_awid(axi_awid),
      .m_axi_awaddr(axi_awaddr),
      .m_axi_awlen(axi_awlen),
      .m_axi_awsize(axi_awsize),
      .m_axi_awburst(axi_awburst),
      .m_axi_awlock(axi_awlock),
      .m_axi_awcache(axi_awcache),
      .m_axi_awprot(axi_awprot),
      .m_axi_awvalid(axi_awvalid),
      .m_axi_awready(axi_awready),
      .m_axi_wdata(axi_wdata),
      .m_axi_wstrb(axi_wstrb),
      .m_axi_wlast(axi_wlast),
      .m_axi_wvalid(axi_wvalid),
      .m_axi_wready(axi_wready),
      .m_axi_bid(axi_bid),
      .m_axi_bresp(axi_bresp),
      .m_axi_bvalid(axi_bvalid),
      .m_axi_bready(axi_bready),
      .m_axi_arid(axi_arid),
      .m_axi_araddr(axi_araddr),
      .m_axi_arlen(axi_arlen),
      .m_axi_arsize(axi_arsize),
      .m_axi_arburst(axi_arburst),
      .m_axi_arlock(axi_arlock),
      .m_axi_arcache(axi_arcache),
      .m_axi_arprot(axi_arprot),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(axi_arready),
      .m_axi_rid(axi_rid),
      .m_axi_rdata(axi_rdata),
      .m_axi_rresp(axi_rresp),
      .m_axi_rlast(axi_rlast),
      .m_axi_rvalid(axi_rvalid),
      .m_axi_rready(axi_rready),
      .irq_in(irq_in),
      .irq_host(irq_host),
      .jtag_tck(jtag_tck),
      .jtag_tms(jtag_tms),
      .jtag_tdi(jtag_tdi),
      .jtag_tdo(jtag_tdo),
      .jtag_trst_n(jtag_trst_n),
      .boot_auto(boot_auto),
      .boot_table_addr(boot_table_addr)
  );

  pg_axi_mem #(
      .NUM_CORES(NUM_CORES)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(axi_awid),
      .s_axi_awaddr(axi_awaddr),
      .s_axi_awlen(axi_awlen),
      .s_axi_awsize(axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awlock(axi_awlock),
      .s_axi_awcache(axi_awcache),
      .s_axi_awprot(axi_awprot),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_wdata(axi_wdata),
      .s_axi_wstrb(axi_wstrb),
      .s_axi_wlast(axi_wlast),
      .s_axi_wvalid(axi_wvalid),
      .s_axi_wready(axi_wready),
      .s_axi_bid(axi_bid),
      .s_axi_bresp(axi_bresp),
      .s_axi_bvalid(axi_bvalid),
      .s_axi_bready(axi_bready),
      .s_axi_arid(axi_arid),
      .s_axi_araddr(axi_araddr),
      .s_axi_arlen(axi_arlen),
      .s_axi_arsize(axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arlock(axi_arlock),
      .s_axi_arcache(axi_arcache),
      .s_axi_arprot(axi_arprot),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_rid(axi_rid),
      .s_axi_rdata(axi_rdata),
      .s_axi_rresp(axi_rresp),
      .s_axi_rlast(axi_rlast),
      .s_axi_rvalid(axi_rvalid),
      .s_axi_rready(axi_rready)
  );

  pg_axil_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .m_axil_awvalid(axil_awvalid),
      .m_axil_awready(axil_awready),
      .m_axil_awaddr(axil_awaddr),
      .m_axil_awprot(axil_awprot),
      .m_axil_wvalid(axil_wvalid),
      .m_axil_wready(axil_wready),
      .m_axil_wdata(axil_wdata),
      .m_axil_wstrb(axil_wstrb),
      .m_axil_bvalid(axil_bvalid),
      .m_axil_bready(axil_bready),
      .m_axil_bresp(axil_bresp),
      .m_axil_arvalid(axil_arvalid),
      .m_axil_arready(axil_arready),
      .m_axil_araddr(axil_araddr),
      .m_axil_arprot(axil_arprot),
      .m_axil_rvalid(axil_rvalid),
      .m_axil_rready(axil_rready),
      .m_axil_rdata(axil_rdata),
      .m_axil_rresp(axil_rresp)
  );

  pg_jtag_probe u_jtag (
      .jtag_tck(jtag_tck),
      .jtag_tms(jtag_tms),
      .jtag_tdi(jtag_tdi),
      .jtag_trst_n(jtag_trst_n),
      .jtag_tdo(jtag_tdo)
  );

  // the plant, the monitors and the backdoor reach nets of the RTL hierarchy. At gate level
  // the backdoor goes to the RAM macros, and the rest is left out.
`ifdef PG_GATE_LEVEL
  `include "pg_gate_backdoor.svh"
`else
  pg_fault_plant #(
      .NUM_CORES(NUM_CORES),
      .NUM_UNITS(NUM_UNITS)
  ) u_plant ();

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_observe
    pg_retire_monitor #(
        .CORE(core),
        .NUM_UNITS(NUM_UNITS)
    ) u_monitor (
        .clk(clk),
        .rst_n(rst_n),
        .rf_write_enable(dut.g_core[core].u_core.rf_write_enable),
        .rf_write_addr(dut.g_core[core].u_core.rf_write_addr),
        .rf_write_data(dut.g_core[core].u_core.rf_write_data),
        .rf_write_load(dut.g_core[core].u_core.rf_write_load),
        .pred_write_enable(dut.g_core[core].u_core.pred_write_enable),
        .pred_write_index(dut.g_core[core].u_core.pred_write_index),
        .pred_write_value(dut.g_core[core].u_core.pred_write_value),
        .acc_write_enable(dut.g_core[core].u_core.acc_write_enable),
        .acc_write_index(dut.g_core[core].u_core.acc_write_index),
        .acc_write_value(dut.g_core[core].u_core.acc_write_value),
        .issue_valid(dut.g_core[core].u_core.issue_valid),
        .issue_pc(dut.g_core[core].u_core.issue_pc),
        .selftest_busy(dut.g_core[core].u_core.selftest_busy)
    );

    pg_irq_monitor #(
        .CORE(core)
    ) u_irq_monitor (
        .clk(clk),
        .rst_n(rst_n),
        .irq_take(dut.g_core[core].u_core.irq_take),
        .irq_take_source(dut.g_core[core].u_core.irq_take_source),
        .issue_valid(dut.g_core[core].u_core.issue_valid),
        .issue_pc(dut.g_core[core].u_core.issue_pc),
        .selftest_busy(dut.g_core[core].u_core.selftest_busy)
    );
  end

  // data TCM backdoor; the blocks of cores that are not built keep the dispatch below legal
  for (genvar core = 0; core < `PG_MAX_CORES; core++) begin : g_backdoor
    if (core < NUM_CORES) begin : g_present
`ifdef PG_ASAP7_MACROS
      // each bank is two macros, the second from index 2048
      function automatic logic [38:0] get(int bank, int index);
        logic [2:0] bank_half;
        bank_half = {bank[1:0], index[11]};
        case (bank_half)
          3'd0: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]];
          3'd1: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]];
          3'd2: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]];
          3'd3: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]];
          3'd4: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]];
          3'd5: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]];
          3'd6: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]];
          3'd7: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]];
        endcase
      endfunction

      function automatic void put(int bank, int index, logic [38:0] value);
        logic [2:0] bank_half;
        bank_half = {bank[1:0], index[11]};
        case (bank_half)
          3'd0: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]] = value;
          3'd1: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]] = value;
          3'd2: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]] = value;
          3'd3: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]] = value;
          3'd4: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]] = value;
          3'd5: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]] = value;
          3'd6: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro.memory[index[10:0]] = value;
          3'd7: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro.memory[index[10:0]] = value;
        endcase
      endfunction
`else
      function automatic logic [38:0] get(int bank, int index);
        case (bank)
          0: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.memory[index];
          1: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.memory[index];
          2: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.memory[index];
          default: return dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.memory[index];
        endcase
      endfunction

      function automatic void put(int bank, int index, logic [38:0] value);
        case (bank)
          0: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.memory[index] = value;
          1: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.memory[index] = value;
          2: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.memory[index] = value;
          default: dut.g_core[core].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.memory[index] = value;
        endcase
      endfunction
`endif
    end else begin : g_present
      function automatic logic [38:0] get(int bank, int index);
        return 'x;
      endfunction

      function automatic void put(int bank, int index, logic [38:0] value);
      endfunction
    end
  end

  function automatic logic [38:0] backdoor_get(int core, int bank, int index);
    case (core)
      0: return g_backdoor[0].g_present.get(bank, index);
      1: return g_backdoor[1].g_present.get(bank, index);
      2: return g_backdoor[2].g_present.get(bank, index);
      3: return g_backdoor[3].g_present.get(bank, index);
      4: return g_backdoor[4].g_present.get(bank, index);
      5: return g_backdoor[5].g_present.get(bank, index);
      6: return g_backdoor[6].g_present.get(bank, index);
      default: return g_backdoor[7].g_present.get(bank, index);
    endcase
  endfunction

  function automatic void backdoor_put(int core, int bank, int index, logic [38:0] value);
    case (core)
      0: g_backdoor[0].g_present.put(bank, index, value);
      1: g_backdoor[1].g_present.put(bank, index, value);
      2: g_backdoor[2].g_present.put(bank, index, value);
      3: g_backdoor[3].g_present.put(bank, index, value);
      4: g_backdoor[4].g_present.put(bank, index, value);
      5: g_backdoor[5].g_present.put(bank, index, value);
      6: g_backdoor[6].g_present.put(bank, index, value);
      default: g_backdoor[7].g_present.put(bank, index, value);
    endcase
  endfunction

`endif

  // cycle count and watchdog
  longint unsigned watchdog_limit = 400000;
  longint unsigned watchdog_scale = 1;
  bit finished = 0;

  // TCK rate runs: the fastest TCK the specification allows (four clk periods) and a slow one
  localparam int TCK_FAST_NS = 10;
  localparam int TCK_SLOW_NS = 100;

  function automatic bit take_suffix(inout string name, input string suffix);
    int length;
    length = name.len() - suffix.len();
    if (length <= 0 || name.substr(length, name.len() - 1) != suffix) return 0;
    name = name.substr(0, length - 1);
    return 1;
  endfunction

  `include "pg_tb_flow.svh"
  `include "pg_tests.svh"

  always @(posedge clk) begin
    pg_tb_pkg::cycle <= pg_tb_pkg::cycle + 1;
    if (pg_tb_pkg::cycle >= watchdog_limit * watchdog_scale && !finished) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, watchdog_limit * watchdog_scale));
      finish_test();
    end
  end

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if ($value$plusargs("MAX_CYCLES=%d", limit)) watchdog_limit = limit;
    if (take_suffix(test_name, "_fasttck")) begin
      u_jtag.fix_period(TCK_FAST_NS);
    end else if (take_suffix(test_name, "_slowtck")) begin
      u_jtag.fix_period(TCK_SLOW_NS);
      watchdog_scale = TCK_SLOW_NS / TCK_FAST_NS;
    end
    if (u_jtag.fixed_half > 0ns) $display("TCK period fixed at %0t", 2 * u_jtag.fixed_half);
    clear_observed();
    setup_environment();
    $display("test %s, seed %0d, %0d cores, %0d units, %0d registers, unit_ops 'h%0h", test_name, test_seed,
             NUM_CORES, NUM_UNITS, NUM_REGS, UNIT_OPS);
    run_test(test_name);
    finish_test();
  end

endmodule
