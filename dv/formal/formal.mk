# router proofs at two to four units, one run per unit count and property group; outside CI

FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_UNITS := 2 3 4
FORMAL_CHECKS := once fault order exchange accumulator bound empty modes cover
FORMAL_RUNS := $(foreach units,$(FORMAL_UNITS),$(foreach check,$(FORMAL_CHECKS),router$(units)_$(check)))
FORMAL_TIMEOUT ?= 1800

formal_units = $(patsubst router%,%,$(firstword $(subst _, ,$(1))))
formal_check = $(lastword $(subst _, ,$(1)))

.PHONY: formal
formal: $(foreach run,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(run).result)
	@failed=0; for run in $(FORMAL_RUNS); do \
	  echo "$$run: $$(cat $(FORMAL_BUILD)/$$run.result)"; \
	  if [ "$$(cat $(FORMAL_BUILD)/$$run.result)" != pass ]; then failed=$$((failed + 1)); fi; \
	done; \
	echo "router proofs and covers: $$(( $(words $(FORMAL_RUNS)) - failed )) passed, $$failed failed or undecided"; \
	[ $$failed -eq 0 ]

# sby reports PASS only for a complete proof; FAIL, UNKNOWN, ERROR and a time-out are not passes
$(FORMAL_BUILD)/%.result: dv-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* dv/formal/pg_router_$(call formal_units,$*).sby \
	  $(call formal_check,$*) > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(awk '/DONE \(/ { sub(/.*DONE \(/, ""); sub(/,.*/, ""); print }' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	case "$$status" in PASS) echo pass > $@ ;; FAIL) echo "fail, counterexample in $(FORMAL_BUILD)/$*" > $@ ;; \
	  "") echo "no answer (time-out or tool error), log $(FORMAL_BUILD)/$*.log" > $@ ;; \
	  *) echo "$$status, log $(FORMAL_BUILD)/$*.log" > $@ ;; esac; \
	echo "formal $*: $$(cat $@)"

# a single proof, for example make formal-router3_order
formal-%: $(FORMAL_BUILD)/%.result
	@grep -qx pass $<
