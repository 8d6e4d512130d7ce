+incdir+rtl/include
+incdir+dv/model
dv/model/pg_isa_pkg.sv
dv/model/pg_model_pkg.sv
dv/model/model_selftest.sv
