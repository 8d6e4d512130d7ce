  // control outputs are known when reset ends and stay known while the cluster idles
  task automatic test_reset_known();
    boot_auto <= 1'b0;
    reset_cluster();
    repeat (32) begin
      @(posedge clk);
      check_outputs_known();
    end
  endtask
