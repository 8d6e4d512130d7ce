+incdir+rtl/include
rtl/cluster/pg_coord_local.v
rtl/cluster/pg_coord_global.v
rtl/cluster/pg_coord.v
dv/checkers/pg_coord_checker.sv
dv/unit/coord/coord_unit_tb.sv
