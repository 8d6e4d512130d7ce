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
dv/tb/pg_remote_bitbang.c
dv/tb/pg_retire_monitor.sv
dv/tb/pg_irq_monitor.sv
dv/tb/pg_fault_plant.sv
dv/checkers/pg_fault_checker.sv
dv/checkers/pg_boundary_checker.sv
dv/tb/tb_top.sv
dv/checkers/pg_router_checker.sv
dv/checkers/pg_decode_checker.sv
dv/checkers/pg_irq_checker.sv
dv/checkers/pg_selftest_start_checker.sv
dv/checkers/pg_debug_checker.sv
dv/checkers/pg_debug_tck_checker.sv
dv/checkers/pg_xfer_checker.sv
dv/checkers/pg_coord_checker.sv
dv/checkers/pg_xbar_checker.sv
dv/checkers/pg_firewall_checker.sv
dv/checkers/pg_engine_checker.sv
dv/checkers/pg_cover_router.sv
dv/checkers/pg_cover_engine.sv
dv/checkers/pg_cover_coord.sv
dv/checkers/pg_cover_firewall.sv
dv/checkers/pg_cover_irq.sv
