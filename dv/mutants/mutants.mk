# one-line RTL mutants: these are deliberate test bugs, each applied to a copy of the tree under build/mutants

MUTANT_CORE_RUNS := smoke isa_alu isa_shift isa_mac isa_mem isa_ctrl isa_illegal fwd cmp_branch random1
MUTANT_LSU_RUNS := smoke isa_mem bank ecc
MUTANT_CLUSTER_RUNS := smoke mutant_regs jtag reset multicore boot_cycles
MUTANT_INTERRUPT_RUNS := irq_priority irq_precise irq_loops host
MUTANT_DEBUG_RUNS := debug_bringup debug_halt_step jtag_reset_debug_access debug_rst_n
MUTANT_BOUNDARY_RUNS := core_debug isa_ctrl isa_illegal irq_loops debug_halt_step host_halt_start router_reroute
MUTANT_ROUTER_RUNS := router_reroute router_two_faults router_split_memory_order router_multi_cycle_split \
  router_hold_paths router_unit0_control router_unrepairable fault_random1

.PHONY: mutants mutants-ci mutant-core mutant-lsu mutant-interconnect mutant-cluster mutant-router mutant-selftest \
  mutant-engine mutant-repair mutant-interrupts mutant-debug mutant-boundary

# catching tests: each fails when any of its runs fails
mutant-core: $(foreach run,$(MUTANT_CORE_RUNS),test-$(run)-default)
mutant-lsu: unit-lsu-1 $(foreach run,$(MUTANT_LSU_RUNS),test-$(run)-default)
mutant-interconnect: unit-xbar-1 test-smoke-default test-multicore-default
mutant-cluster: $(foreach run,$(MUTANT_CLUSTER_RUNS),test-$(run)-default) unit-coord-1
mutant-router: $(foreach run,$(MUTANT_ROUTER_RUNS),test-$(run)-default)
mutant-selftest: unit-selftest-1 unit-selftest2-1 unit-selftestmix-1 test-dr19_defect_record-default
mutant-engine: unit-engine6-1 unit-engine8-1 unit-engine3-1
mutant-repair: unit-xbar-1 test-smoke-default test-mutant_regs-default
mutant-interrupts: unit-irq-1 $(foreach run,$(MUTANT_INTERRUPT_RUNS),test-$(run)-default)
mutant-debug: $(foreach run,$(MUTANT_DEBUG_RUNS),test-$(run)-default)
mutant-boundary: $(foreach run,$(MUTANT_BOUNDARY_RUNS),test-$(run)-default)

MUTANT_JOBS ?= 4
mutant_run = SIM_BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS)

# every row of the table
mutants:
	$(mutant_run) --all

# the rows of units whose own tests pass, as marked in units.tsv: one make target a row, so that
# they share make's job slots with the other runs, and then one step that writes the table
MUTANT_OUTCOMES := $(or $(BUILD),build)/mutants/outcomes
MUTANT_CI_ROWS := $(shell python3 dv/mutants/mutants.py list)
# rows that run their whole catching test or a proof that is not recorded for this RTL
MUTANT_CI_LONG := $(foreach row,$(shell python3 dv/mutants/mutants.py list --long),$(MUTANT_OUTCOMES)/$(row).outcome)

$(MUTANT_OUTCOMES)/%.outcome: dv-force
	@SIM_BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' python3 dv/mutants/mutants.py one $* \
	  --outcomes $(MUTANT_OUTCOMES) --recorded-proofs

mutants-ci: $(foreach row,$(MUTANT_CI_ROWS),$(MUTANT_OUTCOMES)/$(row).outcome)
	@python3 dv/mutants/mutants.py record --outcomes $(MUTANT_OUTCOMES) $(MUTANT_CI_ROWS)
