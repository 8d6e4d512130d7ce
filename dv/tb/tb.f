-f dv/tb/tb_models.f
dv/tb/pg_retire_monitor.sv
dv/tb/pg_irq_monitor.sv
dv/tb/pg_fault_plant.sv
dv/checkers/pg_fault_checker.sv
dv/checkers/pg_dup_checker.sv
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
dv/tb/pg_csr_monitor.sv
dv/checkers/pg_firewall_checker.sv
dv/checkers/pg_engine_checker.sv
dv/checkers/pg_frontend_checker.sv
dv/checkers/pg_exec_checker.sv
dv/checkers/pg_lsu_checker.sv
dv/checkers/pg_host_checker.sv
dv/checkers/pg_regs_checker.sv
dv/checkers/pg_repair_port_checker.sv
dv/checkers/pg_axi_mgr_checker.sv
dv/checkers/pg_fifo_checker.sv
dv/checkers/pg_cover_router.sv
dv/checkers/pg_cover_dup.sv
dv/checkers/pg_cover_engine.sv
dv/checkers/pg_cover_coord.sv
dv/checkers/pg_cover_firewall.sv
dv/checkers/pg_cover_irq.sv
