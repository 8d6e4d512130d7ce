# one-line RTL mutants: these are deliberate test bugs, each applied to a copy of the tree under build/mutants.
# A row runs the one test named in its test column, or its equivalence proof (proofs.tsv).

.PHONY: mutants mutants-ci mutants-proofs mutants-proofs-stale mutants-stale mutants-pick mutants-proof-check

MUTANT_JOBS ?= 2
mutant_script = SIM_BUILD_ERROR_PATTERN='$(SIM_BUILD_ERROR_PATTERN)' python3 dv/mutants/mutants.py
mutant_run = $(mutant_script) run --jobs $(MUTANT_JOBS)

# every row of the table, proofs included
mutants:
	$(mutant_run)

# the proofs alone (or those in ROWS), one make target a proof; their verdicts, keys and times go into
# the table. mutants-proofs-stale runs only those whose key no longer matches.
MUTANT_PROOF_OUTCOMES := $(or $(BUILD),build)/mutants/proof_outcomes
ifneq ($(filter mutants-proofs,$(MAKECMDGOALS)),)
MUTANT_PROOF_ALL := $(shell awk '!/^#/ { print $$1 }' dv/mutants/proofs.tsv)
MUTANT_PROOF_ROWS := $(if $(ROWS),$(filter $(MUTANT_PROOF_ALL),$(ROWS)),$(MUTANT_PROOF_ALL))
endif
ifneq ($(filter mutants-proofs-stale,$(MAKECMDGOALS)),)
MUTANT_PROOF_ROWS := $(shell python3 dv/mutants/mutants.py stale --ids)
ifneq ($(.SHELLSTATUS),0)
$(error the proof keys could not be worked out, so the stale proofs are not known)
endif
endif

$(MUTANT_PROOF_OUTCOMES)/%.outcome: dv-force
	@rm -f $@
	@$(mutant_script) one $* \
	  --outcomes $(MUTANT_PROOF_OUTCOMES)

mutants-proofs mutants-proofs-stale: $(foreach row,$(MUTANT_PROOF_ROWS),$(MUTANT_PROOF_OUTCOMES)/$(row).outcome)
	@$(if $(MUTANT_PROOF_ROWS),python3 dv/mutants/mutants.py record --outcomes $(MUTANT_PROOF_OUTCOMES) \
	  $(MUTANT_PROOF_ROWS),echo "mutant proofs: every recorded key matches, none run")

# the proof method on two small design pairs: one differs only from a nonzero start of an unreset
# register and must be found not equivalent, the other must be proved from any common start
mutants-proof-check:
	@python3 dv/mutants/proof_check.py

# the proofs whose recorded key no longer matches, with the time of their last proof
mutants-stale:
	@python3 dv/mutants/mutants.py stale

# the cheapest catching test of each row in ROWS, from its unit's list in units.tsv, kept in the table
mutants-pick:
	$(mutant_script) pick $(ROWS)

# every row of the table, proofs included and none taken over from the table: one make target a row,
# so that they share make's job slots with the other runs, and then one step that writes the table
# and counts every row, a row without an outcome file as one without a verdict. A proof's times
# change at every run, so they are written only with a new verdict or key.
MUTANT_OUTCOMES := $(or $(BUILD),build)/mutants/outcomes
ifneq ($(filter ci mutants-ci,$(MAKECMDGOALS)),)
MUTANT_CI_ROWS := $(shell python3 dv/mutants/mutants.py list)
ifneq ($(.SHELLSTATUS),0)
$(error the mutant table could not be read: $(MUTANT_CI_ROWS))
endif
# the proofs, longest first, and the tests at the larger builds; the ci target starts them first
MUTANT_CI_LONG := $(foreach row,$(shell python3 dv/mutants/mutants.py list --long),$(MUTANT_OUTCOMES)/$(row).outcome)

$(MUTANT_OUTCOMES)/%.outcome: dv-force
	@rm -f $@
	@$(mutant_script) one $* \
	  --outcomes $(MUTANT_OUTCOMES)

# the catching tests on the tree without a mutant: a kill counts only where its test passes there
MUTANT_CI_BASELINE := $(shell python3 dv/mutants/mutants.py list --baseline $(or $(BUILD),build))
endif

mutants-ci: $(foreach row,$(MUTANT_CI_ROWS),$(MUTANT_OUTCOMES)/$(row).outcome) $(MUTANT_CI_BASELINE)
	@python3 dv/mutants/mutants.py record --outcomes $(MUTANT_OUTCOMES) --baseline $(or $(BUILD),build) --keep-times
