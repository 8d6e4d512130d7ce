[tasks]
beats bounded whole
order bounded whole
refused prove whole
grant1 prove target
grant2 prove target
grant4 prove target
cover cover whole

[options]
prove: mode prove
bounded: mode bmc
beats: depth 12
order: depth 10
cover: mode cover
cover: depth 9

[engines]
prove: abc pdr
bounded: abc bmc3
cover: smtbmc bitwuzla

[script]
beats: read_slang --top pg_xbar_formal -G CHECK=0 pg_xbar_formal.sv pg_xbar.v pg_xbar_initiator.v pg_xbar_target.v pg_xbar_arbiter.v pg_xbar_decode.v pg_firewall.v pg_bus_slice.v pg_fifo.v
order: read_slang --top pg_xbar_formal -G CHECK=1 pg_xbar_formal.sv pg_xbar.v pg_xbar_initiator.v pg_xbar_target.v pg_xbar_arbiter.v pg_xbar_decode.v pg_firewall.v pg_bus_slice.v pg_fifo.v
refused: read_slang --top pg_xbar_formal -G CHECK=2 pg_xbar_formal.sv pg_xbar.v pg_xbar_initiator.v pg_xbar_target.v pg_xbar_arbiter.v pg_xbar_decode.v pg_firewall.v pg_bus_slice.v pg_fifo.v
cover: read_slang --top pg_xbar_formal -G CHECK=3 pg_xbar_formal.sv pg_xbar.v pg_xbar_initiator.v pg_xbar_target.v pg_xbar_arbiter.v pg_xbar_decode.v pg_firewall.v pg_bus_slice.v pg_fifo.v
grant1: read_slang --top pg_xbar_grant_formal -G NUM_CORES=1 pg_xbar_grant_formal.sv pg_xbar_target.v pg_xbar_arbiter.v pg_bus_slice.v pg_fifo.v
grant2: read_slang --top pg_xbar_grant_formal -G NUM_CORES=2 pg_xbar_grant_formal.sv pg_xbar_target.v pg_xbar_arbiter.v pg_bus_slice.v pg_fifo.v
grant4: read_slang --top pg_xbar_grant_formal -G NUM_CORES=4 pg_xbar_grant_formal.sv pg_xbar_target.v pg_xbar_arbiter.v pg_bus_slice.v pg_fifo.v
whole: prep -top pg_xbar_formal
target: prep -top pg_xbar_grant_formal

[files]
rtl/include/pg_defs.vh
rtl/cluster/pg_xbar.v
rtl/cluster/pg_xbar_initiator.v
rtl/cluster/pg_xbar_target.v
rtl/cluster/pg_xbar_arbiter.v
rtl/cluster/pg_xbar_decode.v
rtl/cluster/pg_firewall.v
rtl/cluster/pg_bus_slice.v
rtl/lib/pg_fifo.v
dv/formal/pg_xbar_formal.sv
dv/formal/pg_xbar_grant_formal.sv
