PERF_DIR := $(or $(BUILD),build)/perf
PERF_KERNELS := fir16 fir32 fft dct
PERF_MODES := engine delay dup
PERF_RUNS := $(foreach kernel,$(PERF_KERNELS),$(foreach mode,$(PERF_MODES),$(kernel)-$(mode)))
PERF_TABLE := $(PERF_DIR)/kernels.txt
PERF_SPLITS := $(PERF_DIR)/split_bundles.txt
PERF_DUP := $(PERF_DIR)/duplication.txt
PERF_DUP_SUMMARY := $(PERF_DIR)/duplication.md

.PHONY: perf boot-repair-cycles

# a run writes its rows and pass or fail, and never stops make, so that the table shows every case
$(PERF_DIR)/%.result: dv-force
	@mkdir -p $(@D)
	@rm -f $(PERF_DIR)/$*.bundles
	@if timeout $(DV_TIMEOUT) $(call sim_run,$(DV_TB_F) $(DV_RTL_F),$(DV_TOP),1,$(DV_DEFINES_default) \
	  +TEST=kernel_perf +SEED=1 +KERNEL=$(word 1,$(subst -, ,$*)) +PERF_MODE=$(word 2,$(subst -, ,$*)) \
	  +PERF_OUT=$(PERF_DIR)/$*.tsv +PERF_BUNDLES=$(PERF_DIR)/$*.bundles) > $(PERF_DIR)/$*.log 2>&1; \
	then echo pass > $@; else echo fail > $@; fi
	@test -s $(PERF_DIR)/$*.tsv || echo "$(subst -,	,$*)	-	-	-	-	-	-	-	-	not run, see $(PERF_DIR)/$*.log	-	-	-	-	-	-	-" \
	  > $(PERF_DIR)/$*.tsv
	@echo "perf $*: $$(cat $@)"

# one row per kernel and faulty operator: after engine repair (REPAIR_CFG.REBIND, reroute and
# split), target at most 15% added cycles and no fallback cycle on an unmarked bundle, the same
# repair with duplicated execution on, which must add no cycle, and the delay-only router
# without rebinding beside them
$(PERF_TABLE): $(addprefix $(PERF_DIR)/,$(addsuffix .result,$(PERF_RUNS)))
	@{ printf '%-6s %-12s %10s %8s %7s %9s %7s %8s %8s %7s  %s\n' kernel fault fault-free engine added unmarked marked \
	    dup-on delay added verdict; \
	  for kernel in $(PERF_KERNELS); do \
	    awk -F '\t' -v delay=$(PERF_DIR)/$$kernel-delay.tsv -v dup=$(PERF_DIR)/$$kernel-dup.tsv \
	      'FILENAME == delay { cycles[$$3] = $$4; added[$$3] = $$6; next } \
	      FILENAME == dup { on[$$3] = $$4; next } \
	      { verdict = $$11; \
	        if (!($$3 in on) || on[$$3] == "-") verdict = verdict ", duplication not run"; \
	        else if (on[$$3] != $$4) verdict = verdict ", duplication adds cycles"; \
	        printf "%-6s %-12s %10s %8s %7s %9s %7s %8s %8s %7s  %s\n", $$1, $$3, $$5, $$4, \
	        ($$6 == "-" ? "-" : $$6 "%"), $$8, $$10, ($$3 in on ? on[$$3] : "-"), ($$3 in cycles ? cycles[$$3] : "-"), \
	        (($$3 in added) && added[$$3] != "-" ? added[$$3] "%" : "-"), verdict }' \
	      $(PERF_DIR)/$$kernel-delay.tsv $(PERF_DIR)/$$kernel-dup.tsv $(PERF_DIR)/$$kernel-engine.tsv; \
	  done; } > $@

# duplicated execution after engine repair: compared pairs (DUP_PAIRS) against the ALU, SHIFT
# and MAC-class operations that the image issues, and the operations of the loop bodies that the
# duplication checker saw duplicated at least once. The summary has one row per kernel: the empty
# map, the fault that takes the most cycles after engine repair, and the range of compared pairs
# over the single operator faults.
$(PERF_DUP): $(PERF_TABLE)
	@{ printf '%-6s %-12s %8s %8s %7s %10s %7s %6s %13s %12s\n' kernel fault dup-off dup-on pairs mismatches \
	    issued share body-duplicated participants; \
	  for kernel in $(PERF_KERNELS); do \
	    awk -F '\t' -v engine=$(PERF_DIR)/$$kernel-engine.tsv \
	      'FILENAME == engine { off[$$3] = $$4; next } \
	      { printf "%-6s %-12s %8s %8s %7s %10s %7s %6s %13s %12s\n", $$1, $$3, ($$3 in off ? off[$$3] : "-"), $$4, \
	        $$12, $$13, $$14, ($$15 == "-" ? "-" : $$15 "%"), ($$16 == "-" ? "-" : $$16 " of " $$17), $$18 }' \
	      $(PERF_DIR)/$$kernel-engine.tsv $(PERF_DIR)/$$kernel-dup.tsv; \
	  done; } > $@
	@{ echo "| kernel | fault-free cycles, duplication off / on | worst single operator fault after engine repair, cycles off / on | ALU, SHIFT and MAC operations issued | compared pairs, fault-free (share) | compared pairs under single operator faults (share) | loop-body operations duplicated at least once, fault-free |"; \
	  echo "|---|---|---|---|---|---|---|"; \
	  for kernel in $(PERF_KERNELS); do \
	    awk -F '\t' -v engine=$(PERF_DIR)/$$kernel-engine.tsv -v name=$$kernel \
	      'FILENAME == engine { off[$$3] = $$4; if ($$3 != "none" && $$4 != "-" && (worst == "" || $$4 + 0 > off[worst] + 0)) worst = $$3; next } \
	      { on[$$3] = $$4; pairs[$$3] = $$12; share[$$3] = $$15; issued[$$3] = $$14; body[$$3] = $$16 " of " $$17; \
	        if ($$3 != "none" && $$12 != "-") { if (low == "" || $$12 + 0 < low + 0) { low = $$12; low_share = $$15 } \
	          if (high == "" || $$12 + 0 > high + 0) { high = $$12; high_share = $$15 } } } \
	      END { split(worst, parts, " "); \
	        which = (worst == "" || off[worst] == off["none"]) ? "no fault adds a cycle" : parts[3] " of unit " parts[2]; \
	        printf "| %s | %s / %s | %s / %s (%s) | %s | %s (%s%%) | %s to %s (%s%% to %s%%) | %s |\n", name, off["none"], \
	          on["none"], off[worst], on[worst], which, issued["none"], pairs["none"], share["none"], low, high, low_share, \
	          high_share, body["none"] }' \
	      $(PERF_DIR)/$$kernel-engine.tsv $(PERF_DIR)/$$kernel-dup.tsv; \
	  done; } > $(PERF_DUP_SUMMARY)

# slot use of each loop and the bundles that split under some single operator fault, after
# engine repair
$(PERF_SPLITS): $(PERF_TABLE)
	@for kernel in $(PERF_KERNELS); do \
	  if [ -s $(PERF_DIR)/$$kernel-engine.bundles ]; then cat $(PERF_DIR)/$$kernel-engine.bundles; \
	  else echo "$$kernel: not run, see $(PERF_DIR)/$$kernel-engine.log"; fi; \
	done > $@

# the table's header names the unmarked column, so the count starts at its second line
perf: $(PERF_TABLE) $(PERF_SPLITS) $(PERF_DUP)
	@cat $(PERF_TABLE)
	@echo
	@cat $(PERF_SPLITS)
	@echo
	@cat $(PERF_DUP)
	@echo
	@cat $(PERF_DUP_SUMMARY)
	@failed=$$(grep -l fail $(addprefix $(PERF_DIR)/,$(addsuffix .result,$(PERF_RUNS))) | wc -l); \
	missed=$$({ tail -n +2 $(PERF_TABLE); cat $(PERF_SPLITS); } | grep -c -E 'missed|not run|unmarked|marks differ|adds cycles' || true); \
	echo "perf: $$failed of $(words $(PERF_RUNS)) runs failed a check, $$missed rows missed a target or did not run, tables $(PERF_TABLE), $(PERF_SPLITS), $(PERF_DUP) and $(PERF_DUP_SUMMARY)"; \
	[ $$failed -eq 0 ] && [ $$missed -eq 0 ]

# every self-test, boot repair and firewall run at every build it applies to
REPAIR_LIST := dv/tests/repair_tests.txt
repair_runs = $(shell awk '!/^\#/ { for (i = 2; i < NF; i++) if ($$i == "$(1)") print $$1 }' $(REPAIR_LIST))
REPAIR_RESULTS := $(foreach config,$(DV_CONFIGS),$(foreach run,$(call repair_runs,$(config)),$(DV_BUILD)/sim/$(config)/$(run).result))

.PHONY: test-repair
test-repair: $(REPAIR_RESULTS)
	$(call dv_summary,$(REPAIR_RESULTS),repair runs)

# full boot repair of one operator fault per core, from reset release, at the default and the
# maximal build (the eight-core figure)
BOOT_REPAIR_RESULTS := $(DV_BUILD)/sim/default/boot_one_fault_each.result $(DV_BUILD)/sim/maximal/boot_one_fault_each.result

boot-repair-cycles: $(BOOT_REPAIR_RESULTS)
	@for result in $(BOOT_REPAIR_RESULTS); do \
	  echo "$$(basename $$(dirname $$result)): $$(cat $$result), $$(grep -h 'boot repair cycles' $${result%.result}.log || echo 'no figure, see the log')"; \
	done
	@! grep -q fail $(BOOT_REPAIR_RESULTS)
