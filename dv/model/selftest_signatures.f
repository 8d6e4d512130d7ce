+incdir+rtl/include
dv/model/pg_isa_pkg.sv
dv/model/pg_model_pkg.sv
rtl/core/pg_selftest_topoff.v
dv/model/selftest_signatures.sv
