# router proofs at two to four units, one run per unit count and property group, and the
# capability rule of IF2 at several sizes and operator mixes; outside CI

FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_UNITS := 2 3 4
FORMAL_CHECKS := once fault order exchange accumulator bound empty modes cover
FORMAL_CAPABILITY := u2_full u2_default u3_single u4_default u4_single u6_default u6_single u8_default u8_full
FORMAL_RUNS := $(foreach units,$(FORMAL_UNITS),$(foreach check,$(FORMAL_CHECKS),router$(units)_$(check))) \
  $(addprefix capability_,$(FORMAL_CAPABILITY))
FORMAL_TIMEOUT ?= 1800

formal_sby = $(if $(filter capability_%,$(1)),dv/formal/pg_capability.sby,dv/formal/pg_router_$(patsubst router%,%,$(firstword $(subst _, ,$(1)))).sby)
formal_task = $(if $(filter capability_%,$(1)),$(patsubst capability_%,%,$(1)),$(lastword $(subst _, ,$(1))))

.PHONY: formal
formal: $(foreach run,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(run).result)
	@failed=0; for run in $(FORMAL_RUNS); do \
	  echo "$$run: $$(cat $(FORMAL_BUILD)/$$run.result)"; \
	  if [ "$$(cat $(FORMAL_BUILD)/$$run.result)" != pass ]; then failed=$$((failed + 1)); fi; \
	done; \
	echo "proofs and covers: $$(( $(words $(FORMAL_RUNS)) - failed )) passed, $$failed failed or undecided"; \
	[ $$failed -eq 0 ]

# sby reports PASS only for a complete proof or every cover reached; FAIL, UNKNOWN, ERROR
# and a time-out are not passes
$(FORMAL_BUILD)/%.result: dv-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $(call formal_sby,$*) $(call formal_task,$*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(awk '/DONE \(/ { sub(/.*DONE \(/, ""); sub(/,.*/, ""); print }' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	case "$$status" in PASS) echo pass > $@ ;; FAIL) echo "fail, counterexample in $(FORMAL_BUILD)/$*" > $@ ;; \
	  "") echo "no answer (time-out or tool error), log $(FORMAL_BUILD)/$*.log" > $@ ;; \
	  *) echo "$$status, log $(FORMAL_BUILD)/$*.log" > $@ ;; esac; \
	echo "formal $*: $$(cat $@)"

# a single run, for example make formal-router3_order or make formal-capability_u6_default
formal-%: $(FORMAL_BUILD)/%.result
	@grep -qx pass $<
