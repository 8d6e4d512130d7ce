[tasks]
lsu0
lsu1
repair0
repair1
host
debug

[options]
mode prove

[engines]
abc pdr

[script]
lsu0: read_slang --top pg_firewall_formal -G NUM_CORES=2 -G INDEX=0 pg_firewall_formal.sv pg_firewall.v pg_xbar_decode.v
lsu1: read_slang --top pg_firewall_formal -G NUM_CORES=2 -G INDEX=1 pg_firewall_formal.sv pg_firewall.v pg_xbar_decode.v
repair0: read_slang --top pg_firewall_formal -G NUM_CORES=2 -G INDEX=2 pg_firewall_formal.sv pg_firewall.v pg_xbar_decode.v
repair1: read_slang --top pg_firewall_formal -G NUM_CORES=2 -G INDEX=3 pg_firewall_formal.sv pg_firewall.v pg_xbar_decode.v
host: read_slang --top pg_firewall_formal -G NUM_CORES=2 -G INDEX=4 pg_firewall_formal.sv pg_firewall.v pg_xbar_decode.v
debug: read_slang --top pg_firewall_formal -G NUM_CORES=2 -G INDEX=5 pg_firewall_formal.sv pg_firewall.v pg_xbar_decode.v
prep -top pg_firewall_formal

[files]
rtl/include/pg_defs.vh
rtl/cluster/pg_firewall.v
rtl/cluster/pg_xbar_decode.v
dv/formal/pg_firewall_formal.sv
