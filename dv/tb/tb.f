-f dv/tb/tb_models.f
dv/tb/pg_retire_monitor.sv
dv/tb/pg_irq_monitor.sv
dv/tb/pg_fault_plant.sv
dv/checkers/pg_fault_checker.sv
dv/checkers/pg_boundary_checker.sv
dv/tb/tb_top.sv
dv/checkers/pg_router_checker.sv
dv/checkers/pg_irq_checker.sv
dv/checkers/pg_selftest_start_checker.sv
dv/checkers/pg_debug_checker.sv
dv/checkers/pg_debug_tck_checker.sv
