# line and branch coverage of rtl/ from top-level runs under Verilator

COV_BUILD ?= $(DV_BUILD)/coverage
COV_MIN ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.tsv
COV_CONFIGS ?= default
COV_RUNS_default ?= $(DV_RUNS_default)
COV_RUNS_minimal ?= $(DV_RUNS_minimal)
COV_RUNS_maximal ?= $(DV_RUNS_maximal)
COV_RUNS_hetero ?= $(DV_RUNS_hetero)
COV_FLAGS ?= $(filter-out --binary,$(DV_VERILATOR_FLAGS)) --cc --exe --main --timing --coverage-line --coverage-user
COV_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
COV_JOBS ?= 4
COV_GROUPS ?= 8

cov_results = $(foreach config,$(COV_CONFIGS),$(foreach run,$(COV_RUNS_$(config)),$(COV_BUILD)/$(config)/$(run).result))

.PHONY: coverage coverage-build

coverage-build: $(foreach config,$(COV_CONFIGS),$(COV_BUILD)/$(config)/sim)

# The C++ is compiled in a step of its own, so that the 3 GB that Verilator holds at the
# default build are freed first, and at -O0, because the test processes are very large functions.
$(COV_BUILD)/%/sim: $(DV_SOURCES) dv/coverage.mk
	@mkdir -p $(@D)
	verilator $(COV_FLAGS) --timescale 1ns/1ps --top-module $(DV_TOP) -f $(DV_TB_F) -f $(DV_RTL_F) \
	  $(DV_DEFINES_$*) -Mdir $(@D) -o sim --output-groups $(COV_GROUPS) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	$(MAKE) -C $(@D) -f V$(DV_TOP).mk -j$(COV_JOBS) $(COV_OPT) sim >> $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# a run writes its own coverage file, and only a passing run's file is merged
$(COV_BUILD)/%.result: $$(@D)/sim dv-force
	@rm -f $(basename $@).dat
	@if timeout $(DV_TIMEOUT) $(@D)/sim $(call dv_plusargs,$(*F),$(*D)) +verilator+seed+$(call dv_seed,$(*F)) \
	  +verilator+error+limit+1000000 $(if $(filter $(*F),$(DV_RANDOM_INIT)),+verilator+rand+reset+2) \
	  +verilator+coverage+file+$(basename $@).dat > $(basename $@).log 2>&1 \
	  && [ -s $(basename $@).dat ]; then echo pass > $@; else echo fail > $@; fi
	@echo "coverage $(*F) $(*D): $$(cat $@), $$(grep -E '^[0-9]+ passed' $(basename $@).log | tail -n 1)"

# every run must pass, then line and branch coverage of rtl/ must each reach COV_MIN percent
coverage: $(cov_results)
	@failed=0; for result in $(cov_results); do \
	  if [ "$$(cat $$result)" != pass ]; then failed=$$((failed + 1)); echo "FAIL $${result%.result}.log"; fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "coverage: $$failed runs failed"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $(patsubst %.result,%.dat,$(cov_results))
	python3 dv/coverage/rtl_coverage.py $(COV_BUILD)/merged.dat $(COV_EXCLUSIONS) $(COV_BUILD)/rtl.dat \
	  --table $(COV_BUILD)/files.tsv > /dev/null
	@rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-points $(COV_BUILD)/rtl.dat > /dev/null
	verilator_coverage --report summary $(COV_BUILD)/rtl.dat | tee $(COV_BUILD)/summary.txt
	@tail -n +$$(grep -n '^total' $(COV_BUILD)/files.tsv | cut -d: -f1) $(COV_BUILD)/files.tsv
	@awk -v min=$(COV_MIN) '$$1 == "line" || $$1 == "branch" { seen++; figure = $$3 + 0; \
	  if (figure < min) { low++; print "coverage: " $$1 " " $$3 " is under " min "%" } } \
	  END { if (seen != 2) { print "coverage: no line and branch figures"; exit 1 } exit low > 0 }' \
	  $(COV_BUILD)/summary.txt
	@echo "coverage: line and branch at or above $(COV_MIN)% ($(COV_BUILD)/files.tsv, $(COV_BUILD)/annotate)"
