+incdir+rtl/include
rtl/lib/pg_fifo.v
rtl/cluster/pg_bus_slice.v
rtl/cluster/pg_xbar_arbiter.v
rtl/cluster/pg_xbar_decode.v
rtl/cluster/pg_firewall.v
rtl/cluster/pg_xbar_initiator.v
rtl/cluster/pg_xbar_target.v
rtl/cluster/pg_xbar.v
rtl/cluster/pg_axi_mgr.v
dv/checkers/pg_xbar_checker.sv
dv/checkers/pg_firewall_checker.sv
dv/checkers/pg_axi_mgr_checker.sv
dv/checkers/pg_fifo_checker.sv
dv/unit/xbar/pg_xbar_tb_pkg.sv
dv/unit/xbar/pg_xbar_tb.sv
