BUILD ?= build
RTL_F := rtl/pg_cluster.f
TOP := pg_cluster

# shipped builds: name, parameters
CONFIGS := default minimal maximal hetero
PARAMS_default := NUM_CORES=4 NUM_UNITS=6 NUM_REGS=64
PARAMS_minimal := NUM_CORES=1 NUM_UNITS=2 NUM_REGS=32
PARAMS_maximal := NUM_CORES=8 NUM_UNITS=8 NUM_REGS=64
PARAMS_hetero := NUM_CORES=3 NUM_UNITS=4 NUM_REGS=32 UNIT_OPS=36\'h7EF6EB7EF
# the RAM wrapper's macro branch, which synthesis and layout read, is linted at the minimal build
PARAMS_macro := $(PARAMS_minimal)
DEFINES_macro := PG_ASAP7_MACROS

include tools/tools.mk
-include dv/dv.mk
include dv/coverage.mk
include dv/perf.mk
include dv/unit/unit.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/model/selftest.mk
include dv/diagnosis/diagnosis.mk

# unit testbenches run with the top-level suite
test: unit

.PHONY: all lint elab ci clean tools-check

all: lint elab test

# the longest jobs start first, so that make's scheduler leaves none of them to the end: the coverage
# builds, whose runs wait for them, and the mutant proofs
ci: tools-check lint-maximal coverage-build $(MUTANT_CI_LONG) lint elab test coverage formal mutants-proof-check mutants-ci

lint: $(addprefix lint-,$(CONFIGS)) lint-macro

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) lint/verilator.vlt \
	  $(foreach p,$(PARAMS_$*),-G$(p)) $(foreach d,$(DEFINES_$*),-D$(d)) > $(BUILD)/lint/verilator_$*.log 2>&1 \
	  || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }
	slang --quiet --top $(TOP) -f $(RTL_F) $(foreach p,$(PARAMS_$*),-G $(p)) $(foreach d,$(DEFINES_$*),-D $(d)) \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(CONFIGS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CHECK) --top $(TOP) $(foreach p,$(PARAMS_$*),-G $(p)) -f $(RTL_F) \
	  > $(BUILD)/elab/elab_$*.log 2>&1 || { cat $(BUILD)/elab/elab_$*.log; exit 1; }
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)

include tools/synth.mk

.PHONY: synth-core
synth-core: $(BUILD)/syn/pg_core_timing.txt

# the engine alone at the default build; ENGINE_UNITS=8 for the widest one
.PHONY: synth-engine
synth-engine: $(BUILD)/syn/pg_engine_timing.txt

include tools/pnr.mk
include tools/mutant_eqcheck.mk

# one layout at a time, then the figures of every block, which fail on any miss
.PHONY: pnr pnr-report pnr-equiv gate
pnr:
	$(foreach block,$(PNR_BLOCKS),$(MAKE) pnr-$(block) &&) true
	$(MAKE) pnr-report

pnr-report:
	python3 pnr/pnr_report.py $(foreach block,$(PNR_BLOCKS),$(call pnr_work,$(block)))

pnr-equiv: $(addprefix pnr-equiv-,$(PNR_BLOCKS))

gate: gate-reset gate-smoke
