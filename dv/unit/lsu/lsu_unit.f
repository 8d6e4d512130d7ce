+incdir+rtl/include
rtl/ram/fakeram7_2048x39.v
rtl/ram/pg_ram_sp.v
rtl/core/pg_secded_enc.v
rtl/core/pg_secded_dec.v
rtl/core/pg_dtcm.v
rtl/core/pg_dtcm_ext.v
rtl/core/pg_merge_buffer.v
rtl/core/pg_lsu.v
dv/unit/lsu/lsu_unit_tb.sv
dv/checkers/pg_lsu_checker.sv
