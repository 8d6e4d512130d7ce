+incdir+rtl/include
rtl/lib/pg_fifo.v
rtl/cluster/pg_xfer.v
dv/checkers/pg_xfer_checker.sv
dv/checkers/pg_fifo_checker.sv
dv/unit/xfer/xfer_unit_tb.sv
