`include "pg_defs.vh"

// address decode and firewall of one crossbar initiator against the rights table: a first
// write beat that is accepted into a protected region comes from an initiator that holds the
// right for it. The regions are taken from the address map, the record's core from the decode
module pg_firewall_formal #(
    parameter int NUM_CORES = 2,
    parameter int INDEX = 0
) (
    input logic clk,
    input logic [`PG_BUS_AW-1:0] addr,
    input logic [`PG_BUS_LEN_W-1:0] len,
    input logic [`PG_BUS_SW-1:0] wstrb,
    input logic [8*3-1:0] remap_core,
    input logic [3:0] remap_tasks,
    input logic boot_running,
    input logic [NUM_CORES-1:0] core_halted,
    input logic [NUM_CORES-1:0] rights_local,
    input logic [NUM_CORES-1:0] rights_own_ptcm,
    input logic [NUM_CORES-1:0] rights_master,
    input logic [NUM_CORES-1:0] rights_host
);

  localparam int NC = NUM_CORES;
  localparam int NT = 2 * NC + 2;
  localparam bit IsLsu = INDEX < NC;
  localparam bit IsRepair = INDEX >= NC && INDEX < 2 * NC;
  localparam bit IsHostOrDebug = INDEX >= 2 * NC;
  localparam int PortCore = INDEX % NC;

  logic [NT-1:0] target;
  logic decode_error;
  logic refused;

  pg_xbar_decode #(
      .NUM_CORES  (NC),
      .INDEX      (INDEX),
      .NUM_TARGETS(NT)
  ) decode (
      .addr        (addr),
      .remap_core  (remap_core),
      .remap_tasks (remap_tasks),
      .target      (target),
      .decode_error(decode_error)
  );

  pg_firewall #(
      .NUM_CORES  (NC),
      .INDEX      (INDEX),
      .NUM_TARGETS(NT)
  ) dut (
      .addr           (addr),
      .write          (1'b1),
      .len            (len),
      .wstrb          (wstrb),
      .target         (target),
      .boot_running   (boot_running),
      .core_halted    (core_halted),
      .rights_local   (rights_local),
      .rights_own_ptcm(rights_own_ptcm),
      .rights_master  (rights_master),
      .rights_host    (rights_host),
      .refused        (refused)
  );

  logic accepted;
  assign accepted = !decode_error && !refused;

  // rights of this initiator for core k, from the rights table. A repair port has the host's
  // rights when the host started its transfer or rebinding.
  logic host_like;
  logic master;
  assign host_like = IsHostOrDebug || (IsRepair && rights_host[PortCore]);
  assign master = IsRepair && rights_master[PortCore];

  function automatic logic ptcm_right(int k);
    return (host_like && core_halted[k] && !boot_running) ||
        (IsRepair && PortCore == k && rights_own_ptcm[k]) || master;
  endfunction

  function automatic logic fmap_right(int k);
    return (host_like && core_halted[k] && !boot_running) ||
        (IsRepair && PortCore == k && rights_local[k]);
  endfunction

  function automatic logic record_right(int k);
    return host_like || ((IsLsu || IsRepair) && PortCore == k);
  endfunction

  // words of the burst, in the register block
  logic in_registers;
  logic [NC-1:0] fmap_touched;
  logic [NC-1:0] key_touched;
  logic [NC-1:0] record_touched;

  assign in_registers = addr[31:16] == 16'h3000;

  always_comb begin
    fmap_touched = '0;
    key_touched = '0;
    for (int beat = 0; beat < 16; beat++)
    for (int lane = 0; lane < 4; lane++) begin
      logic [16:0] offset;
      logic strobed;
      offset = {1'b0, addr[15:4], 4'd0} + 17'(16 * beat + 4 * lane);
      strobed = len == 0 ? wstrb[4*lane+:4] != 0 : 1'b1;
      if (beat <= int'(len) && strobed && in_registers)
        for (int k = 0; k < NC; k++) begin
          if (offset >= 17'(32'h1000 + 256 * k) && offset < 17'(32'h1000 + 256 * k + 32'h28))
            fmap_touched[k] = 1'b1;
          if (offset == 17'(32'h1000 + 256 * k + 32'h60)) key_touched[k] = 1'b1;
        end
    end
    for (int k = 0; k < NC; k++)
    record_touched[k] = target[k] && ({1'b0, addr[15:4]} + 13'(len) >= 13'h0FF0);
  end

  logic rights_ok;
  always_comb begin
    rights_ok = 1'b1;
    for (int k = 0; k < NC; k++) begin
      if (addr[31:20] == 12'h200 + 12'(k) && !ptcm_right(k)) rights_ok = 1'b0;
      if (fmap_touched[k] && !fmap_right(k)) rights_ok = 1'b0;
      if (key_touched[k] && !(IsRepair && PortCore == k)) rights_ok = 1'b0;
      if (record_touched[k] && !record_right(k)) rights_ok = 1'b0;
    end
    if (IsLsu && in_registers) rights_ok = 1'b0;
  end

  always @(posedge clk) begin
    if (accepted) assert (rights_ok);
  end

endmodule
