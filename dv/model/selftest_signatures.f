+incdir+rtl/include
dv/model/pg_isa_pkg.sv
dv/model/pg_model_pkg.sv
dv/model/selftest_signatures.sv
