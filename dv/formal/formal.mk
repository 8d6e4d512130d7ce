FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_UNITS := 2 3 4
FORMAL_CHECKS := once fault order exchange accumulator bound empty modes cover
FORMAL_CAPABILITY := u2_default u2_single u3_single u4_default u4_single u6_default u6_single u8_default u8_full
FORMAL_ENGINE := u2 u3 u4 u2_bound u3_bound u4_bound u2_cover u3_cover u4_cover
FORMAL_XBAR := beats order refused grant1 grant2 grant4 cover
FORMAL_FIREWALL := lsu0 lsu1 repair0 repair1 host debug
FORMAL_DEBUG := once bound_clk bound_tck hold
FORMAL_DUP := $(foreach units,$(FORMAL_UNITS),choice_u$(units) exact_u$(units) issue_u$(units) fault_u$(units) \
  miter_u$(units) cover_choice_u$(units) cover_decode_u$(units))
FORMAL_RUNS := $(foreach units,$(FORMAL_UNITS),$(foreach check,$(FORMAL_CHECKS),router$(units)_$(check))) \
  $(addprefix capability_,$(FORMAL_CAPABILITY)) $(addprefix engine_,$(FORMAL_ENGINE)) \
  $(addprefix xbar_,$(FORMAL_XBAR)) $(addprefix firewall_,$(FORMAL_FIREWALL)) \
  $(addprefix debug_,$(FORMAL_DEBUG)) $(addprefix dup_,$(FORMAL_DUP))
# debug_once, the longest, takes about 4 minutes alone and took 11 on a loaded machine
FORMAL_TIMEOUT ?= 1800
# the debug crossing's covers need 80 steps and over six minutes of CPU time, so they run
# alone, as make formal-debug_cover

FORMAL_SBY_capability := pg_capability.sby
FORMAL_SBY_engine := pg_engine_search.sby
FORMAL_SBY_xbar := pg_xbar.sby
FORMAL_SBY_firewall := pg_firewall.sby
FORMAL_SBY_debug := pg_debug.sby
FORMAL_SBY_dup := pg_dup_choice.sby

formal_group = $(firstword $(subst _, ,$(1)))
formal_sby = $(if $(filter router%,$(1)),dv/formal/pg_router.sby,dv/formal/$(FORMAL_SBY_$(call formal_group,$(1))))
formal_task = $(if $(filter router%,$(1)),u$(patsubst router%,%,$(1)),$(patsubst $(call formal_group,$(1))_%,%,$(1)))

.PHONY: formal
formal: $(foreach run,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(run).result)
	@failed=0; known=0; for run in $(FORMAL_RUNS); do \
	  echo "$$run: $$(cat $(FORMAL_BUILD)/$$run.result)"; \
	  case "$$(cat $(FORMAL_BUILD)/$$run.result)" in pass*) ;; \
	    *) if grep -q "^formal-$$run " $(DV_KNOWN); then known=$$((known + 1)); echo "  known: $$(grep "^formal-$$run " $(DV_KNOWN))"; \
	       else failed=$$((failed + 1)); fi ;; esac; \
	done; \
	echo "proofs and covers: $$(( $(words $(FORMAL_RUNS)) - failed - known )) passed, $$known known failures, $$failed failed or undecided"; \
	[ $$failed -eq 0 ]

# sby reports PASS only for a complete proof, a clean bounded check or every cover reached;
# FAIL, UNKNOWN, ERROR and a time-out are not passes. A bounded pass names its depth.
$(FORMAL_BUILD)/%.result: dv-force
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $(call formal_sby,$*) $(call formal_task,$*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(awk '/DONE \(/ { sub(/.*DONE \(/, ""); sub(/,.*/, ""); print }' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	depth=$$(awk '$$1 == "mode" && $$2 == "bmc" { bmc = 1 } $$1 == "depth" { depth = $$2 } END { if (bmc) print depth }' \
	  $(FORMAL_BUILD)/$*/config.sby 2>/dev/null); \
	case "$$status" in \
	  PASS) if [ -n "$$depth" ]; then echo "pass, bounded to depth $$depth, $${seconds}s" > $@; \
	        else echo "pass, $${seconds}s" > $@; fi ;; \
	  FAIL) echo "fail, counterexample in $(FORMAL_BUILD)/$*" > $@ ;; \
	  "") echo "no answer (time-out or tool error), log $(FORMAL_BUILD)/$*.log" > $@ ;; \
	  *) echo "$$status, log $(FORMAL_BUILD)/$*.log" > $@ ;; esac; \
	echo "formal $*: $$(cat $@)"

# a single run, for example make formal-router3_order or make formal-xbar_refused
formal-%: $(FORMAL_BUILD)/%.result
	@grep -q '^pass' $<
