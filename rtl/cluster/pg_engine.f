+incdir+rtl/include
rtl/lib/pg_fifo.v
rtl/core/pg_predecode.v
rtl/cluster/pg_engine_kat.v
rtl/cluster/pg_engine_prep.v
rtl/cluster/pg_engine_search.v
rtl/cluster/pg_engine.v
