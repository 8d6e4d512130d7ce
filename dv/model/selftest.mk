# self-test signature table, generated from the reference model's operator functions

SELFTEST_TABLE := rtl/core/pg_selftest_signatures.v
SELFTEST_GEN_F := dv/model/selftest_signatures.f
SELFTEST_BUILD ?= $(or $(BUILD),build)/selftest

.PHONY: selftest-signatures
selftest-signatures:
	@mkdir -p $(SELFTEST_BUILD)
	$(call sim_run,$(SELFTEST_GEN_F),selftest_signatures,1,+OUT=$(SELFTEST_TABLE) +PATTERNS=$(SELFTEST_BUILD)/patterns.txt) \
	  > $(SELFTEST_BUILD)/generate.log 2>&1 || { cat $(SELFTEST_BUILD)/generate.log; exit 1; }
	@tail -n 1 $(SELFTEST_BUILD)/generate.log
