`include "pg_defs.vh"

module pg_xbar_initiator #(
    parameter NUM_CORES = 4,
    parameter INDEX = 0
) (
    input  wire                                                        clk,
    input  wire                                                        rst_n,
    input  wire [                                             8*3-1:0] remap_core,
    input  wire [                                                 3:0] remap_tasks,
    input  wire                                                        boot_running,
    input  wire [                                       NUM_CORES-1:0] core_halted,
    input  wire [                                       NUM_CORES-1:0] rights_local,
    input  wire [                                       NUM_CORES-1:0] rights_own_ptcm,
    input  wire [                                       NUM_CORES-1:0] rights_master,
    input  wire [                                       NUM_CORES-1:0] rights_host,
    output wire                                                        refused,
    output wire [                                      `PG_BUS_AW-1:0] refused_addr,
    input  wire                                                        s_req_valid,
    output wire                                                        s_req_ready,
    input  wire [                                      `PG_BUS_AW-1:0] s_req_addr,
    input  wire                                                        s_req_write,
    input  wire [                                   `PG_BUS_LEN_W-1:0] s_req_len,
    input  wire                                                        s_req_last,
    input  wire [                                      `PG_BUS_DW-1:0] s_req_wdata,
    input  wire [                                      `PG_BUS_SW-1:0] s_req_wstrb,
    output wire                                                        s_rsp_valid,
    input  wire                                                        s_rsp_ready,
    output wire [                                      `PG_BUS_DW-1:0] s_rsp_rdata,
    output wire [                                                 1:0] s_rsp_err,
    output wire                                                        s_rsp_last,
    output wire [                                 (2*NUM_CORES+2)-1:0] head_target_valid,
    output wire                                                        head_new_ok,
    output wire                                                        head_cont,
    output wire [`PG_BUS_AW+`PG_BUS_LEN_W+`PG_BUS_DW+`PG_BUS_SW+2-1:0] head_payload,
    input  wire [                                 (2*NUM_CORES+2)-1:0] grant,
    input  wire [                                 (2*NUM_CORES+2)-1:0] rsp_hit,
    input  wire [                  (2*NUM_CORES+2)*(`PG_BUS_DW+3)-1:0] rsp_payload,
    output wire                                                        rsp_ready
);

  localparam NUM_TGT = 2 * NUM_CORES + 2;
  localparam AXI_TARGET = 2 * NUM_CORES;
  localparam KEY_W = NUM_TGT + 2;
  localparam REQ_W = `PG_BUS_AW + `PG_BUS_LEN_W + `PG_BUS_DW + `PG_BUS_SW + 2;
  localparam RSP_W = `PG_BUS_DW + 3;
  localparam SLOT_W = REQ_W + NUM_TGT + KEY_W + 3;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // address decode
  wire [NUM_TGT-1:0] decode_onehot;
  wire decode_error;

  pg_xbar_decode #(
      .NUM_CORES  (NUM_CORES),
      .INDEX      (INDEX),
      .NUM_TARGETS(NUM_TGT)
  ) u_decode (
      .addr        (s_req_addr),
      .remap_core  (remap_core),
      .remap_tasks (remap_tasks),
      .target      (decode_onehot),
      .decode_error(decode_error)
  );

  // region firewall, on the first beat of a request
  wire firewall_refused;

  pg_firewall #(
      .NUM_CORES  (NUM_CORES),
      .INDEX      (INDEX),
      .NUM_TARGETS(NUM_TGT)
  ) u_firewall (
      .addr           (s_req_addr),
      .write          (s_req_write),
      .len            (s_req_len),
      .wstrb          (s_req_wstrb),
      .target         (decode_onehot),
      .boot_running   (boot_running),
      .core_halted    (core_halted),
      .rights_local   (rights_local),
      .rights_own_ptcm(rights_own_ptcm),
      .rights_master  (rights_master),
      .rights_host    (rights_host),
      .refused        (firewall_refused)
  );

  // a refused write is answered like an unmapped address
  wire decode_refused = firewall_refused & ~decode_error;
  wire first_error = decode_error | decode_refused;
  wire [NUM_TGT-1:0] first_onehot = decode_onehot & {NUM_TGT{~decode_refused}};

  // AXI reads and writes of one ID may complete in either order, so they
  // count as two targets for response ordering
  wire [KEY_W-1:0] decode_key = {first_error, first_onehot[AXI_TARGET] & s_req_write, first_onehot};

  // Later beats of a write burst take the route of its first beat, so a
  // remap table write in mid-burst cannot split the burst.
  reg burst_open_reg;
  reg [NUM_TGT-1:0] burst_onehot_reg;
  reg burst_error_reg;
  reg [KEY_W-1:0] burst_key_reg;

  wire in_accept = s_req_valid & s_req_ready;
  wire [NUM_TGT-1:0] in_onehot = burst_open_reg ? burst_onehot_reg : first_onehot;
  wire in_error = burst_open_reg ? burst_error_reg : first_error;
  wire in_refused = ~burst_open_reg & decode_refused;
  wire [KEY_W-1:0] in_key = burst_open_reg ? burst_key_reg : decode_key;
  wire in_first = ~burst_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_open_reg <= 1'b0;
    end else if (in_accept && s_req_write) begin
      burst_open_reg <= ~s_req_last;
    end
  end

  always @(posedge clk) begin
    if (in_accept && !burst_open_reg) begin
      burst_onehot_reg <= first_onehot;
      burst_error_reg  <= first_error;
      burst_key_reg    <= decode_key;
    end
  end

  // request slice
  wire [SLOT_W-1:0] in_slot = {
    s_req_addr,
    s_req_write,
    s_req_len,
    s_req_last,
    s_req_wdata,
    s_req_wstrb,
    in_onehot,
    in_key,
    in_error,
    in_refused,
    in_first
  };

  wire head_valid;
  wire head_pop;
  wire [SLOT_W-1:0] head_slot;

  pg_bus_slice #(
      .WIDTH(SLOT_W)
  ) u_req_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_req_valid),
      .s_ready(s_req_ready),
      .s_data (in_slot),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_slot)
  );

  wire [REQ_W-1:0] head_request = head_slot[SLOT_W-1-:REQ_W];
  wire [NUM_TGT-1:0] head_onehot = head_slot[NUM_TGT+KEY_W+2:KEY_W+3];
  wire [KEY_W-1:0] head_key = head_slot[KEY_W+2:3];
  wire head_error = head_slot[2];
  wire head_refused = head_slot[1];
  wire head_first = head_slot[0];
  wire head_write = head_request[REQ_W-1-`PG_BUS_AW];
  wire [`PG_BUS_LEN_W-1:0] head_len = head_request[REQ_W-2-`PG_BUS_AW-:`PG_BUS_LEN_W];
  wire head_last = head_request[`PG_BUS_DW+`PG_BUS_SW];

  // Requests of one initiator go to one target at a time, so responses
  // return in request order without a reorder buffer.
  reg [COUNT_W-1:0] count_reg;
  reg [KEY_W-1:0] key_reg;

  wire order_ok = ((count_reg == {COUNT_W{1'b0}}) | (key_reg == head_key)) & (count_reg != COUNT_MAX);

  assign head_target_valid = {NUM_TGT{head_valid & ~head_error}} & head_onehot;
  assign head_new_ok = head_first & order_ok;
  assign head_cont = ~head_first;
  assign head_payload = head_request;

  // decode error responder
  reg err_busy_reg;
  reg err_absorb_reg;
  reg [`PG_BUS_LEN_W-1:0] err_beats_reg;

  wire err_take = head_valid & head_error & (err_absorb_reg | (~err_busy_reg & head_first & order_ok));
  wire err_rsp_valid = err_busy_reg & ~err_absorb_reg;
  wire err_rsp_last = (err_beats_reg == {`PG_BUS_LEN_W{1'b0}});

  assign head_pop = (|grant) | err_take;

  // a refused request is logged when its first beat is answered here
  assign refused = err_take & head_first & head_refused;
  assign refused_addr = head_request[REQ_W-1-:`PG_BUS_AW];

  // response select
  wire mux_valid;
  reg [RSP_W-1:0] mux_payload;
  integer source;

  always @(*) begin
    mux_payload = {RSP_W{1'b0}};
    for (source = 0; source < NUM_TGT; source = source + 1) begin
      mux_payload = mux_payload | ({RSP_W{rsp_hit[source]}} & rsp_payload[source*RSP_W+:RSP_W]);
    end
    if (err_rsp_valid) begin
      mux_payload = mux_payload | {{`PG_BUS_DW{1'b0}}, `PG_RSP_DECERR, err_rsp_last};
    end
  end

  assign mux_valid = (|rsp_hit) | err_rsp_valid;

  wire rsp_accept = mux_valid & rsp_ready;
  wire rsp_done = rsp_accept & mux_payload[0];
  wire err_accept = err_rsp_valid & rsp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_busy_reg   <= 1'b0;
      err_absorb_reg <= 1'b0;
      err_beats_reg  <= {`PG_BUS_LEN_W{1'b0}};
    end else begin
      if (err_take && head_first) begin
        err_busy_reg   <= 1'b1;
        err_absorb_reg <= head_write & ~head_last;
        err_beats_reg  <= head_write ? {`PG_BUS_LEN_W{1'b0}} : head_len;
      end else if (err_take && head_last) begin
        err_absorb_reg <= 1'b0;
      end else if (err_accept) begin
        if (err_rsp_last) begin
          err_busy_reg <= 1'b0;
        end else begin
          err_beats_reg <= err_beats_reg - 1'b1;
        end
      end
    end
  end

  // outstanding requests
  wire issue = head_pop & head_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      key_reg   <= {KEY_W{1'b0}};
    end else begin
      if (issue && !rsp_done) begin
        count_reg <= count_reg + 1'b1;
      end else if (rsp_done && !issue) begin
        count_reg <= count_reg - 1'b1;
      end
      if (issue) begin
        key_reg <= head_key;
      end
    end
  end

  // response slice
  pg_bus_slice #(
      .WIDTH(RSP_W)
  ) u_rsp_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mux_valid),
      .s_ready(rsp_ready),
      .s_data (mux_payload),
      .m_valid(s_rsp_valid),
      .m_ready(s_rsp_ready),
      .m_data ({s_rsp_rdata, s_rsp_err, s_rsp_last})
  );

endmodule
