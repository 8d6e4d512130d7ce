+incdir+rtl/include
rtl/core/pg_secded_enc.v
rtl/core/pg_secded_dec.v
dv/unit/secded/secded_unit_tb.sv
