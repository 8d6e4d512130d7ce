# localization of stuck-at faults in the unit operators by the boot self-test, measured with
# kyupy on the synthesized ALU, shifter and multiply-accumulate netlists (not part of CI)

DIAGNOSIS_BUILD ?= $(or $(BUILD),build)/diagnosis
DIAGNOSIS_PYTHON ?= python3
DIAGNOSIS_JOBS ?= 3
DIAGNOSIS_OPERATORS := pg_alu pg_shifter pg_mac
DIAGNOSIS_PATTERNS := $(DIAGNOSIS_BUILD)/patterns.txt
$(foreach operator,$(DIAGNOSIS_OPERATORS),$(eval SYNTH_FILES_$(operator) := rtl/core/pg_core.f))

# the pattern listing comes from the signature generator, whose table goes to the build folder here
$(DIAGNOSIS_PATTERNS): $(SELFTEST_GEN_F) dv/model/selftest_signatures.sv dv/model/pg_model_pkg.sv dv/model/pg_isa_pkg.sv \
  rtl/core/pg_selftest_topoff.v
	@mkdir -p $(@D)
	$(call sim_run,$(SELFTEST_GEN_F),selftest_signatures,1,+OUT=$(DIAGNOSIS_BUILD)/signatures.v +PATTERNS=$@) \
	  > $(DIAGNOSIS_BUILD)/generate.log 2>&1 || { cat $(DIAGNOSIS_BUILD)/generate.log; exit 1; }

DIAGNOSIS_SETUP = @$(DIAGNOSIS_PYTHON) -c 'import kyupy, numba, pycosat' 2> /dev/null || $(DIAGNOSIS_PYTHON) -m pip install -q kyupy numba pycosat
DIAGNOSIS_LIBERTY = $(foreach lib,$(ASAP7_SLOW_LIBS),$(if $(findstring asap7sc7p5t_,$(lib)),$(lib)))
DIAGNOSIS_NETLISTS = --alu $(BUILD)/syn/pg_alu.v --shifter $(BUILD)/syn/pg_shifter.v --mac $(BUILD)/syn/pg_mac.v

.PHONY: diagnosis
diagnosis: $(foreach operator,$(DIAGNOSIS_OPERATORS),$(BUILD)/syn/$(operator).v) $(DIAGNOSIS_PATTERNS)
	$(DIAGNOSIS_SETUP)
	$(DIAGNOSIS_PYTHON) dv/diagnosis/diagnosis.py --liberty $(DIAGNOSIS_LIBERTY) $(DIAGNOSIS_NETLISTS) \
	  --patterns $(DIAGNOSIS_PATTERNS) --report $(DIAGNOSIS_BUILD)/report.txt --jobs $(DIAGNOSIS_JOBS)

# the top-off patterns: the generator fault simulates the operator netlists of the synthesis recipe
# under the corner, walk and random patterns and writes patterns for what they miss into the
# self-test's table, from which the signature table is made again
.PHONY: selftest-topoff
selftest-topoff: $(foreach operator,$(DIAGNOSIS_OPERATORS),$(BUILD)/syn/$(operator).v) $(DIAGNOSIS_PATTERNS)
	$(DIAGNOSIS_SETUP)
	$(DIAGNOSIS_PYTHON) dv/diagnosis/topoff.py --liberty $(DIAGNOSIS_LIBERTY) $(DIAGNOSIS_NETLISTS) \
	  --patterns $(DIAGNOSIS_PATTERNS) --table rtl/core/pg_selftest_topoff.v --jobs $(DIAGNOSIS_JOBS) \
	  --log $(DIAGNOSIS_BUILD)/topoff.txt
	$(MAKE) --no-print-directory selftest-signatures

# a top-level boot run at the default build in which core 0's unit 0 has a shifter netlist with one
# net held that only the top-off patterns find; diagnosis must mark exactly that shifter
TOPOFF_FAULT_BUILD := $(DIAGNOSIS_BUILD)/topoff_fault
TOPOFF_FAULT_CELLS := $(foreach kind,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SIMPLE_RVT_TT_201020, \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(kind).v)

.PHONY: selftest-topoff-boot
selftest-topoff-boot: $(BUILD)/syn/pg_shifter.v $(DIAGNOSIS_PATTERNS)
	$(DIAGNOSIS_SETUP)
	$(DIAGNOSIS_PYTHON) dv/diagnosis/topoff_fault.py --liberty $(DIAGNOSIS_LIBERTY) --netlist $(BUILD)/syn/pg_shifter.v \
	  --patterns $(DIAGNOSIS_PATTERNS) --cells $(TOPOFF_FAULT_CELLS) --out $(TOPOFF_FAULT_BUILD)
	@if $(call sim_run,$(DV_TB_F) $(DV_RTL_F) $(TOPOFF_FAULT_BUILD)/files.f,$(DV_TOP),1,$(DV_DEFINES_default) \
	  +define+PG_TOPOFF_FAULT $(SIM_NO_SPECIFY) +TEST=selftest_topoff +SEED=1,,$(TOPOFF_FAULT_BUILD)/models) \
	  > $(TOPOFF_FAULT_BUILD)/run.log 2>&1; then tail -n 3 $(TOPOFF_FAULT_BUILD)/run.log; \
	  else tail -n 30 $(TOPOFF_FAULT_BUILD)/run.log; exit 1; fi
