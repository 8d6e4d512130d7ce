# unit testbenches of the hardest units: file list, top, runs with seeds and parameters

UNIT_BUILD ?= $(or $(BUILD),build)/unit

UNIT_RUNS := secded-1 lsu-1 lsu-2 lsu-3 lsu_macro-1 exec-1 exec-2 capture-1 selftest-1 selftest2-1 selftest8-1 selftestmix-1 \
  xbar-1 xbar-2 xbar8-1 coord-1 coord1-1 coord8-1 irq-1 irq1-1 irq8-1 xfer-1 xfer-2
UNIT_LIST_secded := dv/unit/secded/secded_unit.f
UNIT_TOP_secded := secded_unit_tb
UNIT_LIST_lsu := dv/unit/lsu/lsu_unit.f
UNIT_TOP_lsu := lsu_unit_tb
# the data TCM banks on the simulation models of the ASAP7 macros, through the RAM wrapper's macro branch
UNIT_LIST_lsu_macro := $(UNIT_LIST_lsu)
UNIT_TOP_lsu_macro := lsu_unit_tb
UNIT_ARGS_lsu_macro := +define+PG_ASAP7_MACROS
UNIT_LIST_exec := dv/unit/exec/exec_unit.f
UNIT_TOP_exec := exec_unit_tb
UNIT_LIST_capture := dv/unit/exec/exec_capture.f
UNIT_TOP_capture := exec_capture_tb
UNIT_LIST_selftest := dv/unit/selftest/selftest_unit.f
UNIT_TOP_selftest := selftest_unit_tb
UNIT_LIST_selftest2 := $(UNIT_LIST_selftest)
UNIT_TOP_selftest2 := selftest_unit_tb
UNIT_ARGS_selftest2 := -G NumUnits=2
UNIT_LIST_selftest8 := $(UNIT_LIST_selftest)
UNIT_TOP_selftest8 := selftest_unit_tb
UNIT_ARGS_selftest8 := -G NumUnits=8
# a mix whose unit 3 has a shifter and a multiplier but no ALU (units 0 to 3: 7, 5, 3, 6)
UNIT_LIST_selftestmix := $(UNIT_LIST_selftest)
UNIT_TOP_selftestmix := selftest_unit_tb
UNIT_ARGS_selftestmix := -G NumUnits=4 -G Mix=24\'hCEF
UNIT_LIST_xbar := dv/unit/xbar/xbar_unit.f
UNIT_TOP_xbar := pg_xbar_tb
UNIT_LIST_xbar8 := $(UNIT_LIST_xbar)
UNIT_TOP_xbar8 := pg_xbar_tb
UNIT_ARGS_xbar8 := -G NUM_CORES=8
UNIT_LIST_coord := dv/unit/coord/coord_unit.f
UNIT_TOP_coord := coord_unit_tb
UNIT_LIST_coord1 := $(UNIT_LIST_coord)
UNIT_TOP_coord1 := coord_unit_tb
UNIT_ARGS_coord1 := -G NC=1
UNIT_LIST_coord8 := $(UNIT_LIST_coord)
UNIT_TOP_coord8 := coord_unit_tb
UNIT_ARGS_coord8 := -G NC=8
UNIT_LIST_xfer := dv/unit/xfer/xfer_unit.f
UNIT_TOP_xfer := xfer_unit_tb
UNIT_LIST_irq := dv/unit/irq/irq_unit.f
UNIT_TOP_irq := irq_unit_tb
UNIT_LIST_irq1 := $(UNIT_LIST_irq)
UNIT_TOP_irq1 := irq_unit_tb
UNIT_ARGS_irq1 := -G NUM_CORES=1
UNIT_LIST_irq8 := $(UNIT_LIST_irq)
UNIT_TOP_irq8 := irq_unit_tb
UNIT_ARGS_irq8 := -G NUM_CORES=8

# the rebinding engine, one build per unit count; run engineN-1 is NUM_UNITS=N
UNIT_ENGINE_UNITS := 2 3 4 5 6 7 8
UNIT_ENGINE_RUNS := $(foreach units,$(UNIT_ENGINE_UNITS),engine$(units)-1)
$(foreach units,$(UNIT_ENGINE_UNITS),$(eval UNIT_LIST_engine$(units) := dv/unit/engine/engine_unit.f))
$(foreach units,$(UNIT_ENGINE_UNITS),$(eval UNIT_TOP_engine$(units) := engine_unit_tb))
$(foreach units,$(UNIT_ENGINE_UNITS),$(eval UNIT_ARGS_engine$(units) := -G NUM_UNITS=$(units)))
UNIT_ARGS_engine2 += -G NUM_REGS=32
UNIT_ARGS_engine4 += -G NUM_REGS=32
UNIT_RUNS += $(UNIT_ENGINE_RUNS)

unit_name = $(firstword $(subst -, ,$(1)))
unit_seed = $(lastword $(subst -, ,$(1)))

.PHONY: unit
# a failing run listed as unit-RUN in the known-failures file is reported and does not fail
unit: $(foreach run,$(UNIT_RUNS),$(UNIT_BUILD)/$(run).result)
	@failed=0; known=0; for run in $(UNIT_RUNS); do \
	  listed=$$(grep -c "^unit-$$run " $(or $(DV_KNOWN),dv/known_failures.txt)); \
	  if [ "$$(cat $(UNIT_BUILD)/$$run.result)" = pass ]; then \
	    if [ $$listed -ne 0 ]; then echo "FIXED unit $$run passes, but is listed as a known failure"; fi; \
	  elif [ $$listed -ne 0 ]; then known=$$((known + 1)); echo "KNOWN unit $$run, log $(UNIT_BUILD)/$$run.log"; \
	  else failed=$$((failed + 1)); echo "FAIL unit $$run, log $(UNIT_BUILD)/$$run.log"; fi; \
	done; \
	echo "unit tests: $$(( $(words $(UNIT_RUNS)) - failed - known )) passed, $$failed failed, $$known known failures"; \
	[ $$failed -eq 0 ]

$(UNIT_BUILD)/%.result: dv-force
	@mkdir -p $(@D)
	@n=$(call unit_name,$*); s=$(call unit_seed,$*); \
	if timeout 900 $(call sim_run,$(UNIT_LIST_$(call unit_name,$*)),$(UNIT_TOP_$(call unit_name,$*)),$(call unit_seed,$*),+seed=$(call unit_seed,$*) $(UNIT_ARGS_$(call unit_name,$*))) \
	  > $(basename $@).log 2>&1; then echo pass > $@; else echo fail > $@; fi
	@echo "unit $*: $$(cat $@)"

# a single unit run, for example make unit-lsu-2
unit-%: $(UNIT_BUILD)/%.result
	@tail -n 3 $(UNIT_BUILD)/$*.log; grep -qx pass $<

# every engine build
.PHONY: unit-engine
unit-engine: $(foreach run,$(UNIT_ENGINE_RUNS),$(UNIT_BUILD)/$(run).result)
	@failed=0; for run in $(UNIT_ENGINE_RUNS); do \
	  grep -h -E '^(engine time|single faults|multiple faults)' $(UNIT_BUILD)/$$run.log; \
	  if [ "$$(cat $(UNIT_BUILD)/$$run.result)" != pass ]; then failed=$$((failed + 1)); \
	    echo "FAIL unit $$run, log $(UNIT_BUILD)/$$run.log"; fi; \
	done; \
	echo "engine unit tests: $$(( $(words $(UNIT_ENGINE_RUNS)) - failed )) passed, $$failed failed"; [ $$failed -eq 0 ]
