DV_BUILD ?= $(or $(BUILD),build)/tb
DV_RTL_F ?= rtl/pg_cluster.f
DV_TB_F := dv/tb/tb.f
# the remote_bitbang server in C joins only the builds that can run jtag_openocd, because the
# simulator keeps no compiled model of a build with C sources, and every other run loads a kept one.
DV_REMOTE_F := dv/tb/tb_remote.f
DV_KNOWN := dv/known_failures.txt
DV_TOP := tb_top
# a run's wall-clock guard, far above the longest run (dup_random at the maximal build, about 7
# minutes alone), so that a loaded machine does not stop it; the cycle watchdog of each test is the check
DV_TIMEOUT ?= 3600
# compiled models, one per configuration, loaded by every run of that configuration
DV_MODELS ?= $(DV_BUILD)/models

ifndef SIM_COMMAND
include tools/sim.mk
endif

# configurations, as defines of the testbench top
DV_CONFIGS := default minimal maximal hetero
DV_DEFINES_default := +define+PG_NUM_CORES=4 +define+PG_NUM_UNITS=6 +define+PG_NUM_REGS=64
DV_DEFINES_minimal := +define+PG_NUM_CORES=1 +define+PG_NUM_UNITS=2 +define+PG_NUM_REGS=32
DV_DEFINES_maximal := +define+PG_NUM_CORES=8 +define+PG_NUM_UNITS=8 +define+PG_NUM_REGS=64
# cores 0 and 2 with shifters on units 0, 2 and 3 and multipliers on 0 to 2, core 1 with its only
# multiplier on unit 1 (36'o3757_3353_3757)
DV_DEFINES_hetero := +define+PG_NUM_CORES=3 +define+PG_NUM_UNITS=4 +define+PG_NUM_REGS=32 \
  +define+PG_UNIT_OPS_HEX=7EF6EB7EF
# the minimal build on the simulation models of the ASAP7 macros (the RAM wrapper's macro branch), with a
# short list of runs of its own; ptcm_span, which fetches every program TCM bundle, runs only here. It is not
# one of DV_CONFIGS, so the coverage and repair lists leave it out.
DV_DEFINES_macro := $(DV_DEFINES_minimal) +define+PG_ASAP7_MACROS
DV_RUNS_macro := smoke isa_mem bank ecc ptcm_span
DV_MACRO_RESULTS = $(foreach run,$(DV_RUNS_macro),$(DV_BUILD)/sim/macro/$(run).result)

# runs: directed tests on seed 1, random programs on several seeds, and the design-review
# cases of dv/tests/review_tests.txt (test, configurations, finding) on the configurations listed there
DV_TESTS := smoke isa_alu isa_shift isa_mac isa_mem isa_ctrl isa_illegal fwd cmp_branch bank ecc multicore \
  axi_err host jtag debug_bringup reset boot_cycles core_debug irq_precise irq_loops irq_priority debug_halt_step jtag_reset_debug_access debug_rst_n host_halt_start
# tests that need a second core
DV_MULTICORE_TESTS := irq_follows_task
DV_RANDOM_SEEDS := 1 2 3
# random programs under random repairable fault sets: odd seeds reroute and split, even seeds delay only
DV_FAULT_SEEDS := 1 2 3 4
# MAC-heavy random programs with MAC-class and memory operations side by side on the load-store units, with
# no fault, and under a MAC fault of a load-store unit on every core, where seeds 1 to 4 take the router alone
# in reroute-and-split and delay-only mode, then engine repair with the router in either mode
DV_LSU_MAC_SEEDS := 1 2
DV_LSU_MAC_FAULT_SEEDS := 1 2 3 4
# the same programs behind a whole boot repair with self-test and rebinding, seeds 1 and 2 in either router mode
DV_LSU_MAC_BOOT_SEEDS := 1 2
# OpenOCD drives the TAP in this run, started beside the simulation by its own rule below
DV_TESTS += jtag_openocd
DV_REVIEW_LIST := dv/tests/review_tests.txt
dv_review_runs = $(shell awk '!/^\#/ { for (i = 2; i < NF; i++) if ($$i == "$(1)") print $$1 }' $(DV_REVIEW_LIST))
DV_RUNS := $(DV_TESTS) $(addprefix random,$(DV_RANDOM_SEEDS)) $(addprefix fault_random,$(DV_FAULT_SEEDS)) \
  $(addprefix lsu_mac_bundle,$(DV_LSU_MAC_SEEDS)) $(addprefix lsu_mac_fault,$(DV_LSU_MAC_FAULT_SEEDS)) \
  $(addprefix lsu_mac_boot_repair,$(DV_LSU_MAC_BOOT_SEEDS))
$(foreach config,$(DV_CONFIGS),$(eval DV_RUNS_$(config) := $(DV_RUNS) $(call dv_review_runs,$(config)) \
  $(if $(filter minimal,$(config)),,$(DV_MULTICORE_TESTS))))

# faults of the kernel target runs (kernel_target_fir16 ...), read by the test at run time
DV_KERNEL_TARGET_LIST := dv/tests/kernel_target_runs.txt

# these runs start from a random initial state of the cluster
DV_RANDOM_INIT := smoke random3

# seeded runs are named after their test with the seed appended (random2, lsu_mac_fault3)
DV_SEEDED_TESTS := random fault_random lsu_mac_bundle lsu_mac_fault lsu_mac_boot_repair
dv_no_digits = $(subst 9,,$(subst 8,,$(subst 7,,$(subst 6,,$(subst 5,,$(subst 4,,$(subst 3,,$(subst 2,,$(subst 1,,$(subst 0,,$(1)))))))))))
dv_seeded = $(firstword $(foreach test,$(DV_SEEDED_TESTS),$(if $(filter $(test)%,$(1)),$(if $(patsubst $(test)%,%,$(1)),$(if $(call dv_no_digits,$(patsubst $(test)%,%,$(1))),,$(test))))))
dv_test = $(or $(call dv_seeded,$(1)),$(1))
dv_seed = $(if $(call dv_seeded,$(1)),$(patsubst $(call dv_seeded,$(1))%,%,$(1)),1)
dv_plusargs = $(DV_DEFINES_$(2)) +TEST=$(call dv_test,$(1)) +SEED=$(call dv_seed,$(1)) \
  $(if $(filter kernel_target_% dup_zero_cycles,$(1)),+KERNEL_TARGET_LIST=$(DV_KERNEL_TARGET_LIST))

# make starts the runs in this order, so that no long run is left to the end: the largest configuration
# first and, within one, the runs that took longest (a random initial state, repeated boots with self-test)
DV_CONFIG_ORDER := maximal default hetero minimal
DV_LONG_RUNS := debug_halt_step_slowtck debug_rst_n_result reset_domains firewall_walk smoke reset firewall boot_reset_repair selftest_mux_path boot_axi_errors axi_err \
  lsu_mac_boot_repair1 lsu_mac_boot_repair2 \
  boot_diagnosis_incomplete selftest_operator r2_merge_ext boot_guard_declined boot_one_fault_each boot_no_candidate \
  r2_default_mix r2_pred_forward boot_cycles r2_uninit_store mutant_regs boot_master_stall dr1_write_port \
  dr18_mac_chain boot_master_failure selftest_clean random3 random2 random1 router_reroute host fwd
dv_ordered = $(filter $(DV_RUNS_$(1)),$(DV_LONG_RUNS)) $(filter-out $(DV_LONG_RUNS),$(DV_RUNS_$(1)))
dv_results = $(foreach config,$(filter $(DV_CONFIGS),$(DV_CONFIG_ORDER)) $(filter-out $(DV_CONFIG_ORDER),$(DV_CONFIGS)), \
  $(foreach run,$(call dv_ordered,$(config)),$(DV_BUILD)/$(1)/$(config)/$(run).result))

DV_SOURCES := $(DV_TB_F) $(DV_REMOTE_F) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.c dv/tests/*.sv dv/tests/*.svh dv/model/*.sv dv/checkers/*.sv) \
  $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/include/*.vh)

.PHONY: test test-verilator dv-force
dv-force:

# every run writes pass or fail into its result file and never stops make, so that
# the summary can weigh each failure against the known-failures list
$(DV_BUILD)/sim/%.result: dv-force
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if timeout $(DV_TIMEOUT) $(call sim_run,$(DV_TB_F) $(DV_RTL_F),$(DV_TOP),$(call dv_seed,$(*F)),$(call dv_plusargs,$(*F),$(*D)),$(if $(filter $(*F),$(DV_RANDOM_INIT)),pg_cluster),$(DV_MODELS)) \
	  > $(basename $@).log 2>&1; then echo pass > $@; \
	else status=$$?; echo fail > $@; \
	  echo "run: exit status $$status after $$(($$(date +%s) - start)) s (124: stopped at the $(DV_TIMEOUT) s limit)" >> $(basename $@).log; fi; \
	echo "$(*F) $(*D): $$(cat $@) in $$(($$(date +%s) - start)) s, $$(grep -E '^[0-9]+ passed' $(basename $@).log | tail -n 1)"

# jtag_openocd runs the simulation with OpenOCD beside it (dv/tb/pg_openocd_run.sh); the
# more specific pattern takes these results from the rule above
DV_OPENOCD_SCRIPT := dv/tests/cases/jtag_openocd.cfg

$(DV_BUILD)/sim/%/jtag_openocd.result: dv-force
	@mkdir -p $(@D)
	@if timeout $(DV_TIMEOUT) dv/tb/pg_openocd_run.sh $(basename $@).log $(DV_OPENOCD_SCRIPT) \
	  $(call sim_run,$(DV_TB_F) $(DV_REMOTE_F) $(DV_RTL_F),$(DV_TOP),1,$(call dv_plusargs,jtag_openocd,$*)); \
	  then echo pass > $@; else echo fail > $@; fi
	@echo "jtag_openocd $*: $$(cat $@), $$(grep -E '^[0-9]+ passed' $(basename $@).log | tail -n 1)"

# Verilator runs the same tests, one build per configuration
DV_VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique
DV_VERILATOR_JOBS ?= 4

$(DV_BUILD)/verilator/%/sim: $(DV_SOURCES)
	@mkdir -p $(@D)
	verilator $(DV_VERILATOR_FLAGS) --timescale 1ns/1ps --top-module $(DV_TOP) -f $(DV_TB_F) -f $(DV_REMOTE_F) \
	  -f $(DV_RTL_F) $(DV_DEFINES_$*) -Mdir $(@D) -o sim -j $(DV_VERILATOR_JOBS) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

.SECONDEXPANSION:
$(DV_BUILD)/verilator/%.result: $$(@D)/sim dv-force
	@if timeout $(DV_TIMEOUT) $(@D)/sim $(call dv_plusargs,$(*F),$(*D)) +verilator+seed+$(call dv_seed,$(*F)) \
	  +verilator+error+limit+1000000 $(if $(filter $(*F),$(DV_RANDOM_INIT)),+verilator+rand+reset+2) \
	  > $(basename $@).log 2>&1; then echo pass > $@; else echo fail > $@; fi
	@echo "$(*F) $(*D): $$(cat $@), $$(grep -E '^[0-9]+ passed' $(basename $@).log | tail -n 1)"

# a failure listed in the known-failures file is reported and does not fail the target,
# and a listed run that passes is reported as well
define dv_summary
	@unexpected=0; known=0; passed=0; fixed=0; \
	for result in $(1); do \
	  config=$$(basename $$(dirname $$result)); run=$$(basename $$result .result); name=$$run-$$config; \
	  reason=$$(grep -v '^#' $(DV_KNOWN) | awk -v name=$$name '$$1 == name { $$1 = ""; print substr($$0, 2) }'); \
	  if [ "$$(cat $$result)" = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ -n "$$reason" ]; then fixed=$$((fixed + 1)); echo "UNEXPECTED PASS $$name (listed: $$reason)"; fi; \
	  elif [ -n "$$reason" ]; then \
	    known=$$((known + 1)); echo "KNOWN FAILURE $$name: $$reason"; \
	  else \
	    unexpected=$$((unexpected + 1)); echo "FAIL $$name, log $${result%.result}.log, its last lines:"; \
	    tail -n 15 $${result%.result}.log 2>/dev/null | sed 's/^/  | /'; \
	  fi; \
	done; \
	echo "$(2): $$passed runs passed, $$known known failures, $$unexpected unexpected failures, $$fixed listed runs passed"; \
	[ $$unexpected -eq 0 ]
endef

# CI's share: every run of the default build, and each run that the default build does not have at
# the first other build that lists it. The other builds' share of the suite runs under Verilator in
# the coverage target.
dv_other_configs := minimal hetero maximal
dv_ci_first = $(firstword $(foreach config,$(dv_other_configs),$(if $(filter $(1),$(DV_RUNS_$(config))),$(config))))
dv_ci_extra = $(foreach run,$(sort $(foreach config,$(dv_other_configs),$(DV_RUNS_$(config)))), \
  $(if $(filter $(run),$(DV_RUNS_default)),,$(DV_BUILD)/$(1)/$(call dv_ci_first,$(run))/$(run).result))
# a few runs of the heterogeneous and maximal builds, so that every build runs in the simulator too,
# the random programs with duplication on among them
DV_CI_SPREAD := smoke random1 fault_random1 dup_random dup_fault_random
# runs that CI takes at the minimal build: the CR-2 case of cr_host_chain_rights differs there, and
# regs_contention runs there alone, as one short run, the random programs with duplication on
# take their fourth build there, and debug_rst_n_result and irq_retake_offer, two short sweeps, take
# their second
DV_CI_MINIMAL := cr_host_chain_rights regs_contention dup_random dup_fault_random debug_rst_n_result irq_retake_offer
DV_CI_MINIMAL_ONLY := regs_contention
DV_CI_RESULTS := $(foreach run,$(DV_CI_SPREAD),$(DV_BUILD)/sim/maximal/$(run).result) \
  $(filter-out $(foreach run,$(DV_CI_MINIMAL_ONLY),$(DV_BUILD)/sim/default/$(run).result), \
    $(filter $(DV_BUILD)/sim/default/%,$(call dv_results,sim))) $(call dv_ci_extra,sim) \
  $(foreach run,$(DV_CI_SPREAD),$(DV_BUILD)/sim/hetero/$(run).result) \
  $(foreach run,$(DV_CI_MINIMAL),$(DV_BUILD)/sim/minimal/$(run).result) $(DV_MACRO_RESULTS)

test: $(DV_CI_RESULTS)
	$(call dv_summary,$(DV_CI_RESULTS),simulator)

# every run at every build, and the repair list at every build it names (outside CI)
.PHONY: test-full
test-full: $(call dv_results,sim) $(DV_MACRO_RESULTS) unit test-repair
	$(call dv_summary,$(call dv_results,sim) $(DV_MACRO_RESULTS),simulator)

test-verilator: $(call dv_results,verilator)
	$(call dv_summary,$(call dv_results,verilator),verilator)

# one run: make test-RUN-CONFIG, for example test-isa_alu-default or test-random2-maximal
define dv_run_target
.PHONY: test-$(1)-$(2)
test-$(1)-$(2): $(DV_BUILD)/sim/$(2)/$(1).result
	@tail -n 2 $(DV_BUILD)/sim/$(2)/$(1).log; grep -qx pass $$<
endef
$(foreach config,$(DV_CONFIGS) macro,$(foreach run,$(DV_RUNS_$(config)),$(eval $(call dv_run_target,$(run),$(config)))))

# seed sweeps outside CI: every test of SWEEP_TESTS on every seed of SWEEP_SEEDS at SWEEP_CONFIG,
# for example make sweep SWEEP_CONFIG=hetero SWEEP_SEEDS="$(seq 101 140)". Each log ends with the
# run's CPU time, and the summary weighs failures against the known-failures list as RUN@SEED-CONFIG.
SWEEP_CONFIG ?= default
SWEEP_TESTS ?= random fault_random irq_precise core_debug
SWEEP_SEEDS ?= 101 102 103 104
# plusargs of every sweep run, such as +LSU_MAC_EXTRA=3, and a random initial state of the cluster when set
SWEEP_PLUSARGS ?=
SWEEP_RANDOM_INIT ?=
SWEEP_RESULTS = $(foreach seed,$(SWEEP_SEEDS),$(foreach run,$(SWEEP_TESTS),$(DV_BUILD)/sweep/$(SWEEP_CONFIG)/$(run)@$(seed).result))

$(DV_BUILD)/sweep/%.result: dv-force
	@mkdir -p $(@D)
	@run=$(firstword $(subst @, ,$(*F))); seed=$(lastword $(subst @, ,$(*F))); \
	if env time -f "cpu %U %S s, wall %e s, peak %M KB" -o $(basename $@).time timeout $(DV_TIMEOUT) \
	  $(call sim_run,$(DV_TB_F) $(DV_RTL_F),$(DV_TOP),$$seed,$(DV_DEFINES_$(*D)) +TEST=$$run +SEED=$$seed $(SWEEP_PLUSARGS),$(if $(SWEEP_RANDOM_INIT),pg_cluster),$(DV_MODELS)) \
	  > $(basename $@).log 2>&1; then echo pass > $@; else echo fail > $@; fi; \
	cat $(basename $@).time >> $(basename $@).log; \
	echo "$(*F) $(*D): $$(cat $@), $$(grep -E '^[0-9]+ passed' $(basename $@).log | tail -n 1), $$(cat $(basename $@).time)"

.PHONY: sweep
sweep: $(SWEEP_RESULTS)
	@cat $(SWEEP_RESULTS:.result=.time) | awk '/^cpu/ { runs++; cpu += $$2 + $$3; wall += $$6 } \
	  END { printf "sweep $(SWEEP_CONFIG): %d runs, %.0f s of CPU time, %.0f s of run time\n", runs, cpu, wall }'
	$(call dv_summary,$(SWEEP_RESULTS),sweep $(SWEEP_CONFIG))
