+define+PG_GATE_LEVEL
-f dv/tb/tb_models.f
dv/tb/tb_top.sv
