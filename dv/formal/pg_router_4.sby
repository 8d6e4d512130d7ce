[tasks]
once
fault
order
exchange
accumulator
bound
empty
modes
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc bitwuzla

[script]
once: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=0 pg_router_formal.sv pg_router.v
fault: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=1 pg_router_formal.sv pg_router.v
order: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=2 pg_router_formal.sv pg_router.v
exchange: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=4 pg_router_formal.sv pg_router.v
accumulator: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=5 pg_router_formal.sv pg_router.v
bound: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=3 pg_router_formal.sv pg_router.v
empty: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=7 pg_router_formal.sv pg_router.v
modes: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=8 pg_router_formal.sv pg_router.v
cover: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=6 pg_router_formal.sv pg_router.v
prep -top pg_router_formal

[files]
rtl/include/pg_defs.vh
rtl/core/pg_router.v
dv/formal/pg_router_formal.sv
