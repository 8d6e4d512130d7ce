[tasks]
u2_once proof
u2_fault proof
u2_order proof
u2_exchange proof
u2_accumulator proof
u2_bound proof
u2_empty proof
u2_modes proof
u2_cover cover
u3_once proof
u3_fault proof
u3_order proof
u3_exchange proof
u3_accumulator proof
u3_bound proof
u3_empty proof
u3_modes proof
u3_cover cover
u4_once proof
u4_fault proof
u4_order proof
u4_exchange proof
u4_accumulator proof
u4_bound proof
u4_empty proof
u4_modes proof
u4_cover cover

[options]
proof: mode prove
cover: mode cover
cover: depth 12

[engines]
proof: abc pdr
cover: smtbmc bitwuzla

[script]
u2_once: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=0 pg_router_formal.sv pg_router.v
u2_fault: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=1 pg_router_formal.sv pg_router.v
u2_order: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=2 pg_router_formal.sv pg_router.v
u2_exchange: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=4 pg_router_formal.sv pg_router.v
u2_accumulator: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=5 pg_router_formal.sv pg_router.v
u2_bound: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=3 pg_router_formal.sv pg_router.v
u2_empty: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=7 pg_router_formal.sv pg_router.v
u2_modes: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=8 pg_router_formal.sv pg_router.v
u2_cover: read_slang --top pg_router_formal -G NUM_UNITS=2 -G CHECK=6 pg_router_formal.sv pg_router.v
u3_once: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=0 pg_router_formal.sv pg_router.v
u3_fault: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=1 pg_router_formal.sv pg_router.v
u3_order: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=2 pg_router_formal.sv pg_router.v
u3_exchange: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=4 pg_router_formal.sv pg_router.v
u3_accumulator: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=5 pg_router_formal.sv pg_router.v
u3_bound: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=3 pg_router_formal.sv pg_router.v
u3_empty: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=7 pg_router_formal.sv pg_router.v
u3_modes: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=8 pg_router_formal.sv pg_router.v
u3_cover: read_slang --top pg_router_formal -G NUM_UNITS=3 -G CHECK=6 pg_router_formal.sv pg_router.v
u4_once: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=0 pg_router_formal.sv pg_router.v
u4_fault: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=1 pg_router_formal.sv pg_router.v
u4_order: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=2 pg_router_formal.sv pg_router.v
u4_exchange: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=4 pg_router_formal.sv pg_router.v
u4_accumulator: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=5 pg_router_formal.sv pg_router.v
u4_bound: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=3 pg_router_formal.sv pg_router.v
u4_empty: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=7 pg_router_formal.sv pg_router.v
u4_modes: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=8 pg_router_formal.sv pg_router.v
u4_cover: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=6 pg_router_formal.sv pg_router.v
prep -top pg_router_formal

[files]
rtl/include/pg_defs.vh
rtl/core/pg_router.v
dv/formal/pg_router_formal.sv
