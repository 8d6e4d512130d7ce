+incdir+rtl/include
rtl/core/pg_alu.v
rtl/core/pg_shifter.v
rtl/core/pg_mac.v
dv/unit/exec/exec_unit_tb.sv
