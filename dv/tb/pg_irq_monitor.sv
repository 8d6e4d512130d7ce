`timescale 1ns / 1ps

module pg_irq_monitor #(
    parameter int CORE = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       irq_take,
    input logic [4:0] irq_take_source,
    input logic       issue_valid,
    input logic [9:0] issue_pc,
    input logic       selftest_busy
);
  import pg_tb_pkg::*;

  int issues = 0;
  bit unknown_reported = 0;
  bit vector_due = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      issues = 0;
      vector_due = 0;
    end else if (selftest_busy !== 1'b1) begin
      if ($isunknown({irq_take, issue_valid})) begin
        if (!unknown_reported) fail($sformatf("core %0d: unknown irq_take or issue_valid", CORE));
        unknown_reported = 1;
      end

      // the bundle in ID when the core took the interrupt did not issue, so every issue up
      // to this edge is older than the take
      if (issue_valid === 1'b1) begin
        issues++;
        observed_issue_cycles[CORE].push_back(cycle);

        // the first bundle after a take is the vector
        if (vector_due && observed_irq_takes[CORE].size() > 0)
          observed_irq_takes[CORE][observed_irq_takes[CORE].size()-1].vector_pc = int'(issue_pc);
        vector_due = 0;
      end
      if (irq_take === 1'b1) begin
        require(!$isunknown(irq_take_source), $sformatf("core %0d: irq_take with an unknown source", CORE));
        require(issue_valid !== 1'b1, $sformatf("core %0d: a bundle issued in the cycle of irq_take", CORE));
        observed_irq_takes[CORE].push_back('{cycle, int'(irq_take_source), issues, -1});
        vector_due = 1;
      end
    end
  end

endmodule
