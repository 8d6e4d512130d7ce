`include "pg_defs.vh"

module pg_cover_firewall #(
    parameter NUM_CORES = 4,
    parameter INDEX = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                first_write,
    input logic [          `PG_BUS_LEN_W-1:0] len,
    input logic [            `PG_BUS_SW-1:0] wstrb,
    input logic [          2*NUM_CORES+2-1:0] target,
    input logic                                dtcm_refused,
    input logic                                ptcm_refused,
    input logic                                reaches_record,
    input logic [              NUM_CORES-1:0] own_core,
    input logic [              NUM_CORES-1:0] own_ptcm_ok,
    input logic [              NUM_CORES-1:0] master_rights,
    input logic                                fmap_burst,
    input logic [                         3:0] word_refused,
    input logic [               4*6-1:0] word_classes
);

  localparam NC = NUM_CORES;
  localparam IS_LSU = (INDEX < NC);
  localparam REG_TARGET = 2 * NC + 1;

  // the rule that decided a write, per target kind
  typedef enum logic [3:0] {
    RECORD_REFUSED,
    RECORD_OWN,
    RECORD_HOST,
    PTCM_REFUSED,
    PTCM_OWN,
    PTCM_MASTER,
    PTCM_HOST,
    REGS_PORT_REFUSED,
    REGS_BURST_REFUSED,
    REGS_BURST_FMAP,
    NO_RULE
  } rule_t;

  rule_t rule;

  wire [NC-1:0] dtcm = target[NC-1:0];
  wire [NC-1:0] ptcm = target[2*NC-1:NC];

  always_comb begin
    rule = NO_RULE;
    if (dtcm != '0 && reaches_record) begin
      rule = dtcm_refused ? RECORD_REFUSED : |(dtcm & own_core) ? RECORD_OWN : RECORD_HOST;
    end else if (ptcm != '0) begin
      rule = ptcm_refused ? PTCM_REFUSED : |(ptcm & own_ptcm_ok) ? PTCM_OWN :
          |(ptcm & master_rights) ? PTCM_MASTER : PTCM_HOST;
    end else if (target[REG_TARGET] && IS_LSU) begin
      rule = REGS_PORT_REFUSED;
    end else if (target[REG_TARGET] && len != '0) begin
      rule = fmap_burst ? REGS_BURST_FMAP : REGS_BURST_REFUSED;
    end
  end

  covergroup cg_rule;
    cp_rule: coverpoint rule {
      bins record_refused = {RECORD_REFUSED};
      bins record_own = {RECORD_OWN};
      bins record_host = {RECORD_HOST};
      bins ptcm_refused = {PTCM_REFUSED};
      bins ptcm_own = {PTCM_OWN};
      bins ptcm_master = {PTCM_MASTER};
      bins ptcm_host = {PTCM_HOST};
      bins regs_port_refused = {REGS_PORT_REFUSED};
      bins regs_burst_refused = {REGS_BURST_REFUSED};
      bins regs_burst_fmap = {REGS_BURST_FMAP};
    }
  endgroup

  // register words by class, taken and refused, for single-beat register writes of a non-load-store port
  localparam [2:0] CLASS_HOST = 3'd1;
  localparam [2:0] CLASS_BOOT = 3'd2;
  localparam [2:0] CLASS_HALTED = 3'd3;
  localparam [2:0] CLASS_FMAP = 3'd4;
  localparam [2:0] CLASS_KEY = 3'd5;

  logic [7:0] class_taken;
  logic [7:0] class_refused;

  always_comb begin
    class_taken = '0;
    class_refused = '0;
    if (first_write && target[REG_TARGET] && !IS_LSU && len == '0) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (wstrb[4*lane+:4] != '0) begin
          if (word_refused[lane]) class_refused[word_classes[6*lane+3+:3]] = 1'b1;
          else class_taken[word_classes[6*lane+3+:3]] = 1'b1;
        end
      end
    end
  end

  c_host_taken : cover property (@(posedge clk) disable iff (!rst_n) class_taken[CLASS_HOST]);
  c_host_refused : cover property (@(posedge clk) disable iff (!rst_n) class_refused[CLASS_HOST]);
  c_boot_taken : cover property (@(posedge clk) disable iff (!rst_n) class_taken[CLASS_BOOT]);
  c_boot_refused : cover property (@(posedge clk) disable iff (!rst_n) class_refused[CLASS_BOOT]);
  c_halted_taken : cover property (@(posedge clk) disable iff (!rst_n) class_taken[CLASS_HALTED]);
  c_halted_refused : cover property (@(posedge clk) disable iff (!rst_n) class_refused[CLASS_HALTED]);
  c_fmap_taken : cover property (@(posedge clk) disable iff (!rst_n) class_taken[CLASS_FMAP]);
  c_fmap_refused : cover property (@(posedge clk) disable iff (!rst_n) class_refused[CLASS_FMAP]);
  c_key_taken : cover property (@(posedge clk) disable iff (!rst_n) class_taken[CLASS_KEY]);
  c_key_refused : cover property (@(posedge clk) disable iff (!rst_n) class_refused[CLASS_KEY]);

  cg_rule cov_rule = new;

  always @(posedge clk) begin
    if (rst_n && first_write && rule != NO_RULE) begin
      cov_rule.sample();
    end
  end

endmodule

bind pg_xbar_initiator pg_cover_firewall #(
    .NUM_CORES(NUM_CORES),
    .INDEX    (INDEX)
) u_pg_cover_firewall (
    .clk           (clk),
    .rst_n         (rst_n),
    .first_write   (s_req_valid && s_req_ready && s_req_write && !burst_open_reg && !decode_error),
    .len           (s_req_len),
    .wstrb         (s_req_wstrb),
    .target        (decode_onehot),
    .dtcm_refused  (u_firewall.dtcm_refused),
    .ptcm_refused  (u_firewall.ptcm_refused),
    .reaches_record(u_firewall.reaches_record),
    .own_core      (u_firewall.own_core),
    .own_ptcm_ok   (u_firewall.own_port & rights_own_ptcm),
    .master_rights (u_firewall.master_rights),
    .fmap_burst    (u_firewall.fmap_burst),
    .word_refused  (u_firewall.word_refused),
    .word_classes  ({u_firewall.word_class({s_req_addr[15:4], 2'd3}),
                     u_firewall.word_class({s_req_addr[15:4], 2'd2}),
                     u_firewall.word_class({s_req_addr[15:4], 2'd1}),
                     u_firewall.word_class({s_req_addr[15:4], 2'd0})})
);
