[tasks]
u2_default
u2_single
u3_single
u4_default
u4_single
u6_default
u6_single
u8_default
u8_full

[options]
mode prove

[engines]
abc pdr

[script]
u2_default: read_slang --top pg_capability_formal -G NUM_UNITS=2 -G UNIT_OPS=6'h3f pg_capability_formal.sv pg_capability.v
u2_single: read_slang --top pg_capability_formal -G NUM_UNITS=2 -G UNIT_OPS=6'h0f pg_capability_formal.sv pg_capability.v
u3_single: read_slang --top pg_capability_formal -G NUM_UNITS=3 -G UNIT_OPS=9'hcd pg_capability_formal.sv pg_capability.v
u4_default: read_slang --top pg_capability_formal -G NUM_UNITS=4 -G UNIT_OPS=12'hf6f pg_capability_formal.sv pg_capability.v
u4_single: read_slang --top pg_capability_formal -G NUM_UNITS=4 -G UNIT_OPS=12'h64d pg_capability_formal.sv pg_capability.v
u6_default: read_slang --top pg_capability_formal -G NUM_UNITS=6 -G UNIT_OPS=18'h2dfef pg_capability_formal.sv pg_capability.v
u6_single: read_slang --top pg_capability_formal -G NUM_UNITS=6 -G UNIT_OPS=18'h1924d pg_capability_formal.sv pg_capability.v
u8_default: read_slang --top pg_capability_formal -G NUM_UNITS=8 -G UNIT_OPS=24'hb6dfef pg_capability_formal.sv pg_capability.v
u8_full: read_slang --top pg_capability_formal -G NUM_UNITS=8 -G UNIT_OPS=24'hffffff pg_capability_formal.sv pg_capability.v
prep -top pg_capability_formal

[files]
rtl/include/pg_defs.vh
rtl/core/pg_capability.v
dv/formal/pg_capability_formal.sv
