+incdir+rtl/include
-y rtl/cluster
-y rtl/lib
-y rtl/core
-y rtl/ram
+libext+.v
rtl/cluster/pg_engine.v
dv/unit/engine/engine_ref_pkg.sv
dv/unit/engine/engine_unit_tb.sv
