+incdir+rtl/include
-f rtl/core/pg_core.f
dv/checkers/pg_exec_checker.sv
dv/unit/selftest/selftest_unit_tb.sv
