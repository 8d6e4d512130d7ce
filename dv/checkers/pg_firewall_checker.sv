`include "pg_defs.vh"

// Bound into every crossbar initiator port, where the firewall sits.
module pg_firewall_checker #(
    parameter int NUM_CORES = 4,
    parameter int INDEX = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_req_valid,
    input logic                          s_req_ready,
    input logic [        `PG_BUS_AW-1:0] s_req_addr,
    input logic                          s_req_write,
    input logic [     `PG_BUS_LEN_W-1:0] s_req_len,
    input logic [        `PG_BUS_SW-1:0] s_req_wstrb,
    input logic                          burst_open_reg,
    input logic [(2*NUM_CORES+2)-1:0]    decode_onehot,
    input logic                          decode_error,
    input logic                          firewall_refused,
    input logic                          head_valid,
    input logic                          head_refused,
    input logic                          head_first,
    input logic [(2*NUM_CORES+2)-1:0]    grant,
    input logic                          refused,
    input logic [        `PG_BUS_AW-1:0] refused_addr,
    input logic                          head_error,
    input logic                          boot_running,
    input logic [          NUM_CORES-1:0] core_halted,
    input logic [          NUM_CORES-1:0] rights_local,
    input logic [          NUM_CORES-1:0] rights_own_ptcm,
    input logic [          NUM_CORES-1:0] rights_master,
    input logic [          NUM_CORES-1:0] rights_host
);

  localparam int NumTargets = 2 * NUM_CORES + 2;
  localparam int AxiTarget = 2 * NUM_CORES;
  localparam int RegTarget = 2 * NUM_CORES + 1;
  localparam bit IsLsu = INDEX < NUM_CORES;
  localparam bit IsRepair = INDEX >= NUM_CORES && INDEX < 2 * NUM_CORES;
  localparam int OwnCore = INDEX % NUM_CORES;

  wire first_beat = s_req_valid && s_req_ready && !burst_open_reg && !decode_error;
  wire [15:0] offset = s_req_addr[15:0];
  wire to_dtcm = |decode_onehot[NUM_CORES-1:0];
  wire [12:0] last_line = {1'b0, offset[15:4]} + 13'(s_req_len);

  // only writes are refused
  a_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat && !s_req_write |-> !firewall_refused)
  else $error("a_read_free initiator %0d", INDEX);

  // external memory and data TCM words below the defect record are open to all
  a_external_free :
  assert property (@(posedge clk) disable iff (!rst_n) first_beat && decode_onehot[AxiTarget] |->
      !firewall_refused)
  else $error("a_external_free initiator %0d", INDEX);
  a_dtcm_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat && to_dtcm && last_line < 13'h0FF0 |-> !firewall_refused)
  else $error("a_dtcm_free initiator %0d", INDEX);

  // a core's load-store port writes nothing in the register block
  if (IsLsu) begin : g_lsu
    a_lsu_no_regs :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_beat && s_req_write && decode_onehot[RegTarget] |-> firewall_refused)
    else $error("a_lsu_no_regs initiator %0d", INDEX);
  end

  // only core k's repair port writes its KEY
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_key
    localparam logic [15:0] KeyOffset = 16'h1000 + 16'(256 * core) + 16'h0060;
    if (!(IsRepair && OwnCore == core)) begin : g_foreign
      a_key_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          first_beat && s_req_write && decode_onehot[RegTarget] && offset[15:4] == KeyOffset[15:4] &&
          s_req_wstrb[3:0] != 4'h0 |-> firewall_refused)
      else $error("a_key_owner initiator %0d core %0d", INDEX, core);
    end
  end

  // a refused request reaches no target and is logged once, with its first beat
  a_refused_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_refused |-> grant == '0)
  else $error("a_refused_not_granted initiator %0d", INDEX);
  a_refused_logged :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> head_valid && head_refused && head_first)
  else $error("a_refused_logged initiator %0d", INDEX);

  // no beat of a refused or unmapped request, first or later, is granted to a target
  a_error_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_error |-> grant == '0)
  else $error("a_error_not_granted initiator %0d", INDEX);

  // protected regions are written only with the right for them: program TCMs and fault maps
  // with repair privilege, or with the host's rights while the core is halted. A repair port
  // request has the host's rights when the host started the run that issued it.
  wire host_like = INDEX >= 2 * NUM_CORES || (IsRepair && rights_host[OwnCore]);
  wire accepted_write = first_beat && s_req_write && !firewall_refused;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_rights
    localparam logic [15:0] FmapOffset = 16'h1000 + 16'(256 * core);
    wire halted_free = host_like && core_halted[core] && !boot_running;
    wire ptcm_right = halted_free || (IsRepair && OwnCore == core && rights_own_ptcm[core]) ||
        (IsRepair && rights_master[OwnCore]);
    wire fmap_right = halted_free || (IsRepair && OwnCore == core && rights_local[core]);
    wire fmap_word = decode_onehot[RegTarget] && offset[15:8] == FmapOffset[15:8] &&
        (s_req_len != '0 ? offset[7:4] <= 4'h2 :
         (offset[7:4] < 4'h2 && s_req_wstrb != '0) || (offset[7:4] == 4'h2 && s_req_wstrb[7:0] != '0));

    a_ptcm_right :
    assert property (@(posedge clk) disable iff (!rst_n)
        accepted_write && decode_onehot[NUM_CORES+core] |-> ptcm_right)
    else $error("a_ptcm_right initiator %0d core %0d", INDEX, core);
    a_fmap_right :
    assert property (@(posedge clk) disable iff (!rst_n) accepted_write && fmap_word |-> fmap_right)
    else $error("a_fmap_right initiator %0d core %0d", INDEX, core);
  end

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused);

  wire unused_inputs = ^{refused_addr, NumTargets};

endmodule

bind pg_xbar_initiator pg_firewall_checker #(
    .NUM_CORES(NUM_CORES),
    .INDEX    (INDEX)
) u_pg_firewall_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_addr      (s_req_addr),
    .s_req_write     (s_req_write),
    .s_req_len       (s_req_len),
    .s_req_wstrb     (s_req_wstrb),
    .burst_open_reg  (burst_open_reg),
    .decode_onehot   (decode_onehot),
    .decode_error    (decode_error),
    .firewall_refused(firewall_refused),
    .head_valid      (head_valid),
    .head_refused    (head_refused),
    .head_first      (head_first),
    .grant           (grant),
    .refused         (refused),
    .refused_addr    (refused_addr),
    .head_error      (head_error),
    .boot_running    (boot_running),
    .core_halted     (core_halted),
    .rights_local    (rights_local),
    .rights_own_ptcm (rights_own_ptcm),
    .rights_master   (rights_master),
    .rights_host     (rights_host)
);
