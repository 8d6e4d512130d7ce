COV_BUILD ?= $(DV_BUILD)/coverage
COV_MIN ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.tsv
# the four builds are minimal hetero default maximal, and CI measures the first two
COV_CONFIGS ?= minimal hetero
# the fault plant's mux and path forces take Verilator tens of minutes at the larger builds, so
# their coverage builds carry operator forces only, and their runs plant operator faults alone.
COV_DEFINES_hetero := +define+PG_PLANT_OPERATORS_ONLY
COV_DEFINES_default := +define+PG_PLANT_OPERATORS_ONLY
COV_DEFINES_maximal := +define+PG_PLANT_OPERATORS_ONLY
COV_FLAGS ?= $(filter-out --binary,$(DV_VERILATOR_FLAGS)) --cc --exe --main --timing --coverage-line --coverage-user \
  dv/coverage/coverage.vlt
COV_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
COV_JOBS ?= 2
COV_GROUPS ?= 8
COV_TIMED := python3 dv/coverage/timed.py

# runs of each build, chosen for what they reach within the CI time:
# the single core's instruction set, debug and host paths, host and crossbar requests meeting at the
# register block, the split MFSR, a forwarding-path wait in both router modes, duplicated execution
# (random programs, field faults, the clear race and the halt) and debug commands beside a host self-test at
# the minimal build, duplication in random programs, task moves, spare and swap and a second election at the
# heterogeneous build, and outside CI the aborts and one fault on each core at the default build and units 6
# and 7 at the maximal build. The debug tests
# that halt core 0 plant a read-port mux fault on it, which the operator-only builds refuse, so they run
# at the minimal build alone.
COV_RUNS_minimal ?= ecc jtag host core_debug smoke debug_bringup isa_illegal isa_ctrl axi_err irq_precise \
  irq_priority isa_alu router_reroute router_unit0_control router_unrepairable fault_random1 fault_random2 \
  firewall jtag_reset_debug_access fault_random4 debug_rst_n mfsr_cycle_split router_split_mfsr \
  router_split_memory_order regs_arbitration dup_random dup_fault_random dup_field_operator dup_dd5_clear_race \
  dup_halt_bound debug_over_host_selftest
COV_RUNS_default ?= router_reroute router_unit0_control firewall irq_follows_task \
  multicore random1 boot_one_fault_each xfer_abort_burst xfer_abort_barrier
COV_RUNS_hetero ?= boot_single_multiplier boot_master_failure irq_follows_task multicore router_reroute \
  mfsr_cycle_split dup_random
COV_RUNS_maximal ?= isa_alu multicore boot_one_fault_each

# unit testbench runs (dv/unit/unit.mk), each build with the cover checkers of its unit
COV_UNIT_RUNS ?= coord-1 irq-1 xbar-2 xbar-6 engine6-1 lsu-1 exec-1 capture-1 selftest-1 xfer-1 dup-1 pair-1
COV_UNIT_COVERS_coord := dv/checkers/pg_cover_coord.sv
COV_UNIT_COVERS_irq := dv/checkers/pg_cover_irq.sv
COV_UNIT_COVERS_xbar := dv/checkers/pg_cover_firewall.sv
COV_UNIT_COVERS_engine := dv/checkers/pg_cover_engine.sv dv/checkers/pg_engine_checker.sv
cov_unit_kind = $(if $(filter engine%,$(1)),engine,$(patsubst %1,%,$(patsubst %8,%,$(1))))

cov_results = $(foreach config,$(COV_CONFIGS),$(foreach run,$(COV_RUNS_$(config)),$(COV_BUILD)/$(config)/$(run).result)) \
  $(foreach run,$(COV_UNIT_RUNS),$(COV_BUILD)/unit/$(run).result)

.PHONY: coverage coverage-build coverage-exclusions

# One build at a time, in the order of COV_CONFIGS, because the verilation of a build holds several
# GB. The builds run in one recipe, because make starts a target whose prerequisite is still running
# only after it has handed out every other job of the goal, which left the builds to the end of CI.
# The top-level runs wait for this target rather than for their own build, so that no second make
# builds it beside the first.
coverage-build:
	@$(foreach config,$(COV_CONFIGS),$(MAKE) --no-print-directory $(COV_BUILD)/$(config)/sim || exit 1;)

# every exclusion must stand on the lines that its key names, checked before any build starts
coverage-exclusions:
	python3 dv/coverage/rtl_coverage.py --check $(COV_EXCLUSIONS)

# the C++ is compiled in a step of its own, so that the memory that Verilator holds is freed
# first, and at -O0, because the test processes become very large functions.
$(COV_BUILD)/%/sim: $(DV_SOURCES) dv/coverage/coverage.vlt | coverage-exclusions
	@mkdir -p $(@D)
	@rm -f $(@D)/times.tsv
	$(COV_TIMED) $(@D)/times.tsv -- verilator $(COV_FLAGS) --timescale 1ns/1ps --top-module $(DV_TOP) \
	  -f $(DV_TB_F) -f $(DV_REMOTE_F) -f $(DV_RTL_F) $(DV_DEFINES_$*) $(COV_DEFINES_$*) -Mdir $(@D) -o sim --output-groups $(COV_GROUPS) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	$(COV_TIMED) $(@D)/times.tsv -- $(MAKE) -C $(@D) -f V$(DV_TOP).mk -j$(COV_JOBS) $(COV_OPT) sim \
	  >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# unit testbenches are small, and build beside the top-level ones. Their C++ is compiled as one file,
# because one file per class with precompiled headers took about twice the CPU time.
$(COV_BUILD)/unit/%/sim: $(DV_SOURCES) $(wildcard dv/unit/*/*.sv dv/unit/*/*.f) dv/coverage/coverage.vlt | coverage-exclusions
	@mkdir -p $(@D)
	@rm -f $(@D)/times.tsv
	$(COV_TIMED) $(@D)/times.tsv -- verilator $(COV_FLAGS) --timescale 1ns/1ps --top-module $(UNIT_TOP_$*) \
	  -f $(UNIT_LIST_$*) $(COV_UNIT_COVERS_$(call cov_unit_kind,$*)) $(subst -G ,-G,$(UNIT_ARGS_$*)) \
	  -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	$(COV_TIMED) $(@D)/times.tsv -- $(MAKE) -C $(@D) -f V$(UNIT_TOP_$*).mk -j$(COV_JOBS) $(COV_OPT) VM_PARALLEL_BUILDS=0 sim \
	  >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_BUILD)/unit/%.result: $(COV_BUILD)/unit/$$(call unit_name,$$*)/sim dv-force
	@rm -f $(basename $@).dat
	@if timeout $(DV_TIMEOUT) $(COV_TIMED) $(basename $@).time -- $< +seed=$(call unit_seed,$*) \
	  +verilator+seed+$(call unit_seed,$*) +verilator+coverage+file+$(basename $@).dat > $(basename $@).log 2>&1 \
	  && [ -s $(basename $@).dat ]; then echo pass > $@; else echo fail > $@; fi
	@echo "coverage unit $*: $$(cat $@)"

# a run writes its own coverage file, and only a passing run's file is merged; a static pattern keeps
# the unit runs on their own rule above
cov_top_results = $(foreach config,$(DV_CONFIGS),$(foreach run,$(COV_RUNS_$(config)),$(COV_BUILD)/$(config)/$(run).result))
$(cov_top_results): $(COV_BUILD)/%.result: coverage-build dv-force
	@rm -f $(basename $@).dat
	@if timeout $(DV_TIMEOUT) $(COV_TIMED) $(basename $@).time -- \
	  $(@D)/sim $(call dv_plusargs,$(*F),$(*D)) +verilator+seed+$(call dv_seed,$(*F)) \
	  +verilator+error+limit+1000000 $(if $(filter $(*F),$(DV_RANDOM_INIT)),+verilator+rand+reset+2) \
	  +verilator+coverage+file+$(basename $@).dat > $(basename $@).log 2>&1 \
	  && [ -s $(basename $@).dat ]; then echo pass > $@; else echo fail > $@; fi
	@echo "coverage $(*F) $(*D): $$(cat $@), $$(grep -E '^[0-9]+ passed' $(basename $@).log | tail -n 1)"

# figures of one build, or of the unit runs
cov_groups = $(COV_CONFIGS) $(if $(COV_UNIT_RUNS),unit)
define cov_group_figures
	@verilator_coverage --write $(COV_BUILD)/$(1)/merged.dat $(patsubst %.result,%.dat,$(filter $(COV_BUILD)/$(1)/%,$(cov_results)))
	@python3 dv/coverage/rtl_coverage.py $(COV_BUILD)/$(1)/merged.dat $(COV_EXCLUSIONS) $(COV_BUILD)/$(1)/rtl.dat \
	  --partial > /dev/null || [ $$? -eq 3 ]
	@verilator_coverage --report summary $(COV_BUILD)/$(1)/rtl.dat | \
	  awk '$$1 == "line" || $$1 == "branch" { kind = $$1; sub(/^[^:]*: */, ""); print "coverage $(1) " kind ": " $$0 }'

endef

# every run must pass, line and branch coverage of rtl/ must each reach COV_MIN percent, and
# every cover point must be reached unless the exclusions list it as unreachable
coverage: coverage-exclusions $(cov_results)
	@failed=0; for result in $(cov_results); do \
	  if [ "$$(cat $$result)" != pass ]; then failed=$$((failed + 1)); echo "FAIL $${result%.result}.log"; fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "coverage: $$failed runs failed"; exit 1; }
	@rm -f $(COV_BUILD)/runs.tsv
	@for result in $(cov_results); do \
	  printf '%s\t%s\t' $$(basename $$(dirname $$result)) $$(basename $$result .result) >> $(COV_BUILD)/runs.tsv; \
	  cut -f 1-3 $${result%.result}.time | tail -n 1 >> $(COV_BUILD)/runs.tsv; \
	done
	$(foreach group,$(cov_groups),$(call cov_group_figures,$(group)))
	verilator_coverage --write $(COV_BUILD)/merged.dat $(foreach group,$(cov_groups),$(COV_BUILD)/$(group)/merged.dat)
	python3 dv/coverage/rtl_coverage.py $(COV_BUILD)/merged.dat $(COV_EXCLUSIONS) $(COV_BUILD)/rtl.dat \
	  --known $(DV_KNOWN) --table $(COV_BUILD)/files.tsv > /dev/null || [ $$? -eq 3 ]
	@rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-points $(COV_BUILD)/rtl.dat > /dev/null
	verilator_coverage --report summary $(COV_BUILD)/rtl.dat | tee $(COV_BUILD)/summary.txt
	@tail -n +$$(grep -n '^total' $(COV_BUILD)/files.tsv | cut -d: -f1) $(COV_BUILD)/files.tsv
	@awk -F '\t' '{ wall[$$1] += $$3; cpu[$$1] += $$4 } END { for (group in cpu) \
	  printf "coverage runs %s: %.0f s CPU, %.0f s wall\n", group, cpu[group], wall[group] }' $(COV_BUILD)/runs.tsv
	@for build in $(COV_CONFIGS) $(addprefix unit/,$(sort $(foreach run,$(COV_UNIT_RUNS),$(call unit_name,$(run))))); do \
	  awk -F '\t' -v build=$$build '{ wall += $$1; cpu += $$2; if ($$3 > peak) peak = $$3 } \
	  END { printf "coverage build %s: %.0f s CPU, %.0f s wall, %d MB peak\n", build, cpu, wall, peak }' \
	  $(COV_BUILD)/$$build/times.tsv || exit 1; done
	@awk -v min=$(COV_MIN) '$$1 == "line" || $$1 == "branch" { seen++; figure = $$3 + 0; \
	  if (figure < min) { low++; print "coverage: " $$1 " " $$3 " is under " min "%" } } \
	  END { if (seen != 2) { print "coverage: no line and branch figures"; exit 1 } exit low > 0 }' \
	  $(COV_BUILD)/summary.txt
	@grep '^  known miss' $(COV_BUILD)/files.tsv || true
	@! grep -q '^  not reached' $(COV_BUILD)/files.tsv || { echo "coverage: cover points not reached"; exit 1; }
	@echo "coverage: line and branch at or above $(COV_MIN)%, every cover point reached or listed ($(COV_BUILD)/files.tsv)"
