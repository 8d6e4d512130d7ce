+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tests
dv/model/pg_isa_pkg.sv
dv/model/pg_model_pkg.sv
dv/tb/pg_tb_pkg.sv
dv/tb/pg_scoreboard_pkg.sv
dv/tests/pg_test_pkg.sv
dv/tests/cases/pg_kernel_pkg.sv
dv/tb/pg_axi_mem.sv
dv/tb/pg_axil_host.sv
dv/tb/pg_jtag_probe.sv
