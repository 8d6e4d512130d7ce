+incdir+rtl/include
rtl/cluster/pg_irq.v
dv/checkers/pg_irq_checker.sv
dv/unit/irq/irq_unit_tb.sv
