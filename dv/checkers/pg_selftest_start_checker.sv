module pg_selftest_start_checker (
    input logic clk,
    input logic rst_n,
    input logic selftest_start,
    input logic core_halted
);

  // self-test drives the issue packet, so it may only start on a halted core
  assert property (@(posedge clk) disable iff (!rst_n) selftest_start |-> core_halted)
  else $error("self-test started while the core is not halted");

  cover property (@(posedge clk) disable iff (!rst_n) selftest_start);

endmodule

bind pg_core pg_selftest_start_checker u_pg_selftest_start_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .selftest_start(selftest_start),
    .core_halted   (core_halted)
);
