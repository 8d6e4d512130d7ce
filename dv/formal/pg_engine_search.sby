[tasks]
u2 prove placement
u3 prove placement
u4 bounded placement
u2_bound prove bound
u3_bound prove bound
u4_bound bounded bound
u2_cover cover
u3_cover cover
u4_cover cover

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 12
cover: mode cover
u2_cover: depth 16
u3_cover: depth 20
u4_cover: depth 24

[engines]
prove: abc pdr
bounded: abc bmc3
cover: smtbmc bitwuzla

[script]
u2: read_slang --top pg_engine_search_formal -G NUM_UNITS=2 -G CHECK=0 pg_engine_search_formal.sv pg_engine_search.v
u3: read_slang --top pg_engine_search_formal -G NUM_UNITS=3 -G CHECK=0 pg_engine_search_formal.sv pg_engine_search.v
u4: read_slang --top pg_engine_search_formal -G NUM_UNITS=4 -G CHECK=0 pg_engine_search_formal.sv pg_engine_search.v
u2_bound: read_slang --top pg_engine_search_formal -G NUM_UNITS=2 -G CHECK=1 pg_engine_search_formal.sv pg_engine_search.v
u3_bound: read_slang --top pg_engine_search_formal -G NUM_UNITS=3 -G CHECK=1 pg_engine_search_formal.sv pg_engine_search.v
u4_bound: read_slang --top pg_engine_search_formal -G NUM_UNITS=4 -G CHECK=1 pg_engine_search_formal.sv pg_engine_search.v
u2_cover: read_slang --top pg_engine_search_formal -G NUM_UNITS=2 -G CHECK=2 pg_engine_search_formal.sv pg_engine_search.v
u3_cover: read_slang --top pg_engine_search_formal -G NUM_UNITS=3 -G CHECK=2 pg_engine_search_formal.sv pg_engine_search.v
u4_cover: read_slang --top pg_engine_search_formal -G NUM_UNITS=4 -G CHECK=2 pg_engine_search_formal.sv pg_engine_search.v
prep -top pg_engine_search_formal

[files]
rtl/include/pg_defs.vh
rtl/cluster/pg_engine_search.v
dv/formal/pg_engine_search_formal.sv
