# localization of stuck-at faults in the unit operators by the boot self-test, measured with
# kyupy on the synthesized ALU, shifter and multiply-accumulate netlists (not part of CI)

DIAGNOSIS_BUILD ?= $(or $(BUILD),build)/diagnosis
DIAGNOSIS_PYTHON ?= python3
DIAGNOSIS_JOBS ?= 3
DIAGNOSIS_OPERATORS := pg_alu pg_shifter pg_mac
DIAGNOSIS_PATTERNS := $(DIAGNOSIS_BUILD)/patterns.txt
$(foreach operator,$(DIAGNOSIS_OPERATORS),$(eval SYNTH_FILES_$(operator) := rtl/core/pg_core.f))

# the pattern listing comes from the signature generator, whose table goes to the build folder here
$(DIAGNOSIS_PATTERNS): $(SELFTEST_GEN_F) dv/model/selftest_signatures.sv dv/model/pg_model_pkg.sv dv/model/pg_isa_pkg.sv
	@mkdir -p $(@D)
	$(call sim_run,$(SELFTEST_GEN_F),selftest_signatures,1,+OUT=$(DIAGNOSIS_BUILD)/signatures.v +PATTERNS=$@) \
	  > $(DIAGNOSIS_BUILD)/generate.log 2>&1 || { cat $(DIAGNOSIS_BUILD)/generate.log; exit 1; }

.PHONY: diagnosis
diagnosis: $(foreach operator,$(DIAGNOSIS_OPERATORS),$(BUILD)/syn/$(operator).v) $(DIAGNOSIS_PATTERNS)
	@$(DIAGNOSIS_PYTHON) -c 'import kyupy, numba' 2> /dev/null || $(DIAGNOSIS_PYTHON) -m pip install -q kyupy numba
	$(DIAGNOSIS_PYTHON) dv/diagnosis/diagnosis.py --liberty $(foreach lib,$(ASAP7_SLOW_LIBS),$(if $(findstring asap7sc7p5t_,$(lib)),$(lib))) \
	  --alu $(BUILD)/syn/pg_alu.v --shifter $(BUILD)/syn/pg_shifter.v --mac $(BUILD)/syn/pg_mac.v \
	  --patterns $(DIAGNOSIS_PATTERNS) --report $(DIAGNOSIS_BUILD)/report.txt --jobs $(DIAGNOSIS_JOBS)
