+incdir+rtl/include
dv/model/pg_isa_pkg.sv
rtl/core/pg_alu.v
rtl/core/pg_shifter.v
rtl/core/pg_mac.v
rtl/core/pg_unit.v
rtl/core/pg_regfile.v
rtl/core/pg_predfile.v
rtl/core/pg_accfile.v
rtl/core/pg_exec.v
rtl/core/pg_dup_compare.v
rtl/core/pg_dup_report.v
dv/checkers/pg_exec_checker.sv
dv/unit/exec/exec_pair_tb.sv
