[tasks]
once prove crossing
bound_clk prove side
bound_tck prove side
hold prove side
cover crossing

[options]
prove: mode prove
cover: mode cover
cover: depth 80
crossing: multiclock on

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
once: read_slang --top pg_debug_formal -G CHECK=0 -G CLK_HALF_MIN=1 -G CLK_HALF_MAX=2 -G TCK_HALF_MIN=1 -G TCK_HALF_MAX=12 pg_debug_formal.sv pg_debug.v pg_debug_tck.v pg_sync.v pg_sync_async_reset.v
cover: read_slang --top pg_debug_formal -G CHECK=1 -G CLK_HALF_MIN=1 -G CLK_HALF_MAX=1 -G TCK_HALF_MIN=1 -G TCK_HALF_MAX=1 pg_debug_formal.sv pg_debug.v pg_debug_tck.v pg_sync.v pg_sync_async_reset.v
bound_clk: read_slang --top pg_debug_side_formal -G SIDE=0 pg_debug_side_formal.sv pg_debug.v pg_debug_tck.v pg_sync.v pg_sync_async_reset.v
bound_tck: read_slang --top pg_debug_side_formal -G SIDE=1 pg_debug_side_formal.sv pg_debug.v pg_debug_tck.v pg_sync.v pg_sync_async_reset.v
hold: read_slang --top pg_debug_side_formal -G SIDE=2 pg_debug_side_formal.sv pg_debug.v pg_debug_tck.v pg_sync.v pg_sync_async_reset.v
crossing: prep -top pg_debug_formal
side: prep -top pg_debug_side_formal

[files]
rtl/include/pg_defs.vh
rtl/cluster/pg_debug.v
rtl/cluster/pg_debug_tck.v
rtl/lib/pg_sync.v
rtl/lib/pg_sync_async_reset.v
dv/formal/pg_debug_formal.sv
dv/formal/pg_debug_side_formal.sv
