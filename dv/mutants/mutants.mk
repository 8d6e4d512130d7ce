# one-line RTL mutants: these are deliberate test bugs, each applied to a copy of the tree under build/mutants

MUTANT_CORE_RUNS := smoke isa_alu isa_shift isa_mac isa_mem isa_ctrl isa_illegal fwd cmp_branch random1
MUTANT_LSU_RUNS := smoke isa_mem bank ecc
MUTANT_CLUSTER_RUNS := smoke mutant_regs jtag reset multicore boot_cycles

.PHONY: mutants mutants-ci mutant-core mutant-lsu mutant-interconnect mutant-cluster

# catching tests: each fails when any of its runs fails
mutant-core: $(foreach run,$(MUTANT_CORE_RUNS),test-$(run)-default)
mutant-lsu: unit-lsu-1 $(foreach run,$(MUTANT_LSU_RUNS),test-$(run)-default)
mutant-interconnect: unit-xbar-1 test-smoke-default test-multicore-default
mutant-cluster: $(foreach run,$(MUTANT_CLUSTER_RUNS),test-$(run)-default)

MUTANT_JOBS ?= 4
mutant_run = SIM_BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS)

# every row of the table
mutants:
	$(mutant_run) --all

# the rows of units whose own tests pass, as marked in units.tsv
mutants-ci:
	$(mutant_run) --recorded-proofs
