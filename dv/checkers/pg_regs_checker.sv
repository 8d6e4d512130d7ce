module pg_regs_checker (
    input logic clk,
    input logic rst_n,
    input logic host_req_valid,
    input logic host_req_ready,
    input logic s_req_valid,
    input logic s_req_ready
);

  logic host_take;
  logic bus_take;
  logic meet;
  logic served;
  logic host_last;

  assign host_take = host_req_valid && host_req_ready;
  assign bus_take  = s_req_valid && s_req_ready;
  assign meet      = host_req_valid && s_req_valid && (host_take || bus_take);

  // side of the last access taken, from the handshakes alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served    <= 1'b0;
      host_last <= 1'b0;
    end else if (host_take || bus_take) begin
      served    <= 1'b1;
      host_last <= host_take;
    end
  end

  a_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_take && bus_take))
  else $error("a_one_side: host and bus request taken in one cycle");

  // the first meeting after reset may go either way
  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) meet && served |-> (host_last ? bus_take : host_take))
  else $error("a_round_robin: %s taken again although the %s requests", host_last ? "host" : "bus",
              host_last ? "bus" : "host");

  c_meet_after_host :
  cover property (@(posedge clk) disable iff (!rst_n) meet && served && host_last);

  c_meet_after_bus :
  cover property (@(posedge clk) disable iff (!rst_n) meet && served && !host_last);

endmodule

bind pg_regs pg_regs_checker u_pg_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready)
);
