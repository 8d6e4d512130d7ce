+incdir+rtl/include
rtl/core/pg_alu.v
rtl/core/pg_shifter.v
rtl/core/pg_mac.v
rtl/core/pg_unit.v
rtl/core/pg_regfile.v
rtl/core/pg_predfile.v
rtl/core/pg_accfile.v
rtl/core/pg_exec.v
dv/checkers/pg_exec_checker.sv
dv/unit/exec/exec_capture_tb.sv
