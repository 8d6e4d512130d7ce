[tasks]
once
fault
order
bound

[options]
mode prove

[engines]
abc pdr

[script]
once: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=0 pg_router_formal.sv pg_router.v
fault: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=1 pg_router_formal.sv pg_router.v
order: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=2 pg_router_formal.sv pg_router.v
bound: read_slang --top pg_router_formal -G NUM_UNITS=4 -G CHECK=3 pg_router_formal.sv pg_router.v
prep -top pg_router_formal

[files]
rtl/include/pg_defs.vh
rtl/core/pg_router.v
dv/formal/pg_router_formal.sv
