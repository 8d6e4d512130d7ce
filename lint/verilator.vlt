`verilator_config

// jtag_trst_n resets the TCK side asynchronously and reaches the clk side as a level through
// the debug module's synchronizer, which resets the crossing's posted-result flag
lint_off -rule SYNCASYNCNET -file "*rtl/cluster/pg_cluster.v" -match "*jtag_trst_n*"
