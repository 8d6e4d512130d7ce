module pg_cover_irq #(
    parameter NUM_CORES = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  NUM_CORES-1:0] take,
    input logic [NUM_CORES*5-1:0] take_source
);

  // sources 0 to 15 are the irq_in lines, 16 to 25 the cluster events, 26 to 31 have no input
  logic [4:0] source;

  covergroup cg_take;
    cp_source: coverpoint source {
      bins line[] = {[0:15]};
      bins boot_done = {16};
      bins boot_error = {17};
      bins tasks_ended = {18};
      bins exception = {19};
      bins ecc = {20};
      bins bus_error = {21};
      bins firewall = {22};
      bins xfer_done = {23};
      bins xfer_error = {24};
      bins dup_mismatch = {25};
    }
  endgroup

  cg_take cov_take = new;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (take[core]) begin
          source = take_source[5*core+:5];
          cov_take.sample();
        end
      end
    end
  end

endmodule

bind pg_irq pg_cover_irq #(
    .NUM_CORES(NUM_CORES)
) u_pg_cover_irq (
    .clk        (clk),
    .rst_n      (rst_n),
    .take       (irq_take),
    .take_source(irq_take_source)
);
