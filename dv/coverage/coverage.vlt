`verilator_config
// the testbench, model and checkers count no line or branch points of their own, only their cover properties
coverage_off -file "dv/*"
