`timescale 1ns / 1ps

module pg_retire_monitor #(
    parameter int CORE = 0,
    parameter int NUM_UNITS = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_UNITS-1:0]    rf_write_enable,
    input logic [NUM_UNITS*6-1:0]  rf_write_addr,
    input logic [NUM_UNITS*32-1:0] rf_write_data,
    input logic [NUM_UNITS-1:0]    rf_write_load,
    input logic [NUM_UNITS-1:0]    pred_write_enable,
    input logic [NUM_UNITS*3-1:0]  pred_write_index,
    input logic [NUM_UNITS-1:0]    pred_write_value,
    input logic [NUM_UNITS-1:0]    acc_write_enable,
    input logic [NUM_UNITS*2-1:0]  acc_write_index,
    input logic [NUM_UNITS*40-1:0] acc_write_value,
    input logic                    issue_valid,
    input logic [9:0]              issue_pc,
    input logic                    selftest_busy
);
  import pg_tb_pkg::*;

  bit unknown_reported = 0;

  function automatic void record_register(int unit);
    int index;
    index = int'(rf_write_addr[6*unit+:6]);
    observed_regs[CORE][index].push_back(rf_write_data[32*unit+:32]);
    require(!$isunknown(rf_write_data[32*unit+:32]),
            $sformatf("core %0d unit %0d: unknown value written to r%0d", CORE, unit, index));
  endfunction

  always @(posedge clk) begin
    // self-test patterns overwrite registers outside any program, so they are not retired
    if (rst_n === 1'b1 && selftest_busy !== 1'b1) begin
      bit [63:0] load_written;
      bit [63:0] other_written;
      bit [7:0]  preds_written;
      bit [3:0]  accs_written;
      if ($isunknown({rf_write_enable, pred_write_enable, acc_write_enable, issue_valid})) begin
        if (!unknown_reported) fail($sformatf("core %0d: unknown write enable or issue_valid", CORE));
        unknown_reported = 1;
      end

      // a load result is older than any other write of its cycle, so it goes first
      load_written = '0;
      other_written = '0;
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (rf_write_enable[unit] === 1'b1 && rf_write_load[unit] === 1'b1) begin
          require(!load_written[rf_write_addr[6*unit+:6]],
                  $sformatf("core %0d: two loads write r%0d in one cycle", CORE, rf_write_addr[6*unit+:6]));
          load_written[rf_write_addr[6*unit+:6]] = 1'b1;
          record_register(unit);
        end
      end
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (rf_write_enable[unit] === 1'b1 && rf_write_load[unit] !== 1'b1) begin
          require(!other_written[rf_write_addr[6*unit+:6]],
                  $sformatf("core %0d: two operations write r%0d in one cycle", CORE, rf_write_addr[6*unit+:6]));
          other_written[rf_write_addr[6*unit+:6]] = 1'b1;
          record_register(unit);
        end
      end

      preds_written = '0;
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (pred_write_enable[unit] === 1'b1) begin
          int index;
          index = int'(pred_write_index[3*unit+:3]);
          require(!preds_written[index], $sformatf("core %0d: two writes of p%0d in one cycle", CORE, index));
          preds_written[index] = 1'b1;
          observed_preds[CORE][index].push_back(pred_write_value[unit] === 1'b1);
        end
      end

      accs_written = '0;
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (acc_write_enable[unit] === 1'b1) begin
          int index;
          index = int'(acc_write_index[2*unit+:2]);
          require(!accs_written[index], $sformatf("core %0d: two writes of a%0d in one cycle", CORE, index));
          accs_written[index] = 1'b1;
          observed_accs[CORE][index].push_back(acc_write_value[40*unit+:40]);
        end
      end

      if (issue_valid === 1'b1) begin
        if (observed_issues[CORE] == 0) observed_first_issue[CORE] = longint'(cycle);
        observed_issues[CORE]++;
      end
    end
  end

endmodule
