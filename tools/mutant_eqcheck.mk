# a proof row of the mutant table tried with the installed equivalence checker: the mutated copy is
# synthesized and proved against the reference of the original RTL (make mutant-eqcheck-M60).
# It gives no verdict to the table, for the reasons in tools/README.rst.
MUTANT_EQ_MODE ?= replace
MUTANT_EQ_WALL ?= 900

mutant-eqcheck-%:
	MUTANT_EQ_WALL=$(MUTANT_EQ_WALL) tools/mutant_eqcheck.sh $* $(MUTANT_EQ_MODE) \
	  $(BUILD)/mutants/eqcheck/$*-$(MUTANT_EQ_MODE) \
	  $(filter-out %fakeram7_2048x39.lib %fakeram7_256x256.lib,$(ASAP7_SLOW_LIBS))
