UNIT_BUILD ?= $(or $(BUILD),build)/unit
UNIT_TIMEOUT ?= 900

UNIT_RUNS := secded-1 lsu-1 lsu-2 lsu-3 lsu_macro-1 exec-1 exec-2 capture-1 dup-1 dup8-1 pair-1 selftest-1 selftest2-1 selftest8-1 selftestmix-1 \
  xbar-1 xbar-2 xbar8-1 coord-1 coord1-1 coord8-1 irq-1 irq1-1 irq8-1 xfer-1 xfer-2 model-1
UNIT_LIST_secded := dv/unit/secded/secded_unit.f
UNIT_TOP_secded := secded_unit_tb
UNIT_LIST_lsu := dv/unit/lsu/lsu_unit.f
UNIT_TOP_lsu := lsu_unit_tb
UNIT_LIST_exec := dv/unit/exec/exec_unit.f
UNIT_TOP_exec := exec_unit_tb
UNIT_LIST_capture := dv/unit/exec/exec_capture.f
UNIT_TOP_capture := exec_capture_tb
UNIT_LIST_dup := dv/unit/exec/exec_dup.f
UNIT_TOP_dup := exec_dup_tb
UNIT_LIST_pair := dv/unit/exec/exec_pair.f
UNIT_TOP_pair := exec_pair_tb
UNIT_LIST_selftest := dv/unit/selftest/selftest_unit.f
UNIT_TOP_selftest := selftest_unit_tb
UNIT_LIST_xbar := dv/unit/xbar/xbar_unit.f
UNIT_TOP_xbar := pg_xbar_tb
UNIT_LIST_coord := dv/unit/coord/coord_unit.f
UNIT_TOP_coord := coord_unit_tb
UNIT_LIST_xfer := dv/unit/xfer/xfer_unit.f
UNIT_TOP_xfer := xfer_unit_tb
UNIT_LIST_irq := dv/unit/irq/irq_unit.f
UNIT_TOP_irq := irq_unit_tb
# the reference model's own checks, without RTL
UNIT_LIST_model := dv/model/model_selftest.f
UNIT_TOP_model := model_selftest

# another build of a testbench: run name, testbench, arguments
define unit_variant
UNIT_LIST_$(1) := $$(UNIT_LIST_$(2))
UNIT_TOP_$(1) := $$(UNIT_TOP_$(2))
UNIT_ARGS_$(1) := $(3)
endef

# the data TCM banks on the simulation models of the ASAP7 macros, through the RAM wrapper's macro branch
$(eval $(call unit_variant,lsu_macro,lsu,+define+PG_ASAP7_MACROS))
$(eval $(call unit_variant,selftest2,selftest,-G NumUnits=2))
$(eval $(call unit_variant,selftest8,selftest,-G NumUnits=8))
# a mix whose unit 3 has a shifter and a multiplier but no ALU (units 0 to 3: 7, 5, 3, 6)
$(eval $(call unit_variant,selftestmix,selftest,-G NumUnits=4 -G Mix=24\'hCEF))
$(eval $(call unit_variant,dup8,dup,-G NumUnits=8))
$(eval $(call unit_variant,xbar8,xbar,-G NUM_CORES=8))
$(eval $(call unit_variant,coord1,coord,-G NC=1))
$(eval $(call unit_variant,coord8,coord,-G NC=8))
$(eval $(call unit_variant,irq1,irq,-G NUM_CORES=1))
$(eval $(call unit_variant,irq8,irq,-G NUM_CORES=8))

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
	@if timeout $(UNIT_TIMEOUT) $(call sim_run,$(UNIT_LIST_$(call unit_name,$*)),$(UNIT_TOP_$(call unit_name,$*)),$(call unit_seed,$*),+seed=$(call unit_seed,$*) $(UNIT_ARGS_$(call unit_name,$*))) \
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
