+incdir+rtl/include
rtl/core/pg_dup_compare.v
rtl/core/pg_dup_report.v
dv/unit/exec/exec_dup_tb.sv
