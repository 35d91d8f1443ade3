# mutants.mk: the mutation check (included from the root Makefile, run from the repository root).
#
#   make mutants        every entry of dv/mutants/mutants.tsv (deliberate one-line faults): the
#                       named tests first pass on the unmutated RTL (the normal test targets,
#                       reusing their builds), then each fault is applied to a copy of the tree in
#                       build/mutants/<id>/tree and its test runs there with the normal rules;
#                       entries run in parallel under make -j
#   make mutant.<id>    one entry (a test entry after the baseline)
#   make mutants-check  every entry's old text is still found in rtl/ (the table is not stale)
#
# Results in build/mutants/<id>/status and the summary line
# "mutants: K killed, S survived, W waived, E errors of N"; the target fails unless every entry
# is killed, proved equivalent by its eqy proof (dv/mutants/eqy/<id>.eqy) or one of at most two
# waived entries. MUTANT_BUILD_JOBS: C++ compile jobs of one mutant's Verilator build.
MUTANTS_RUN := python3 dv/mutants/run_mutants.py
MUTANTS_TABLE := dv/mutants/mutants.tsv
# Entry ids, and the <test>.<config> ids of the named tests (entries proved equivalent name none).
MUTANT_IDS := $(shell awk -F'\t' '!/^$(hash)/ && NF > 1 && $$1 != "id" { print $$1 }' \
  $(MUTANTS_TABLE))
# The eqy proofs, the longest single jobs, start first under make -j.
MUTANT_EQ_IDS := $(shell awk -F'\t' '!/^$(hash)/ && NF > 1 && $$5 == "equivalent" { print $$1 }' \
  $(MUTANTS_TABLE))
MUTANT_TEST_IDS := $(sort $(shell awk -F'\t' '!/^$(hash)/ && NF > 1 && $$1 != "id" && \
  $$5 != "equivalent" { print $$5 "." $$6 }' $(MUTANTS_TABLE)))
MUTANT_BUILD_JOBS ?= 2
# 1: the baseline runs the named tests (make test rules); 0: it only reads the results of an
# earlier make test in the same build folder (the second phase of .ci/run).
MUTANT_BASELINE_RUN ?= 1

.PHONY: mutants mutants-baseline mutants-check
mutants-check:
	@$(MUTANTS_RUN) check

mutants-baseline: mutants-check \
  $(if $(filter 1,$(MUTANT_BASELINE_RUN)),$(addprefix test.,$(MUTANT_TEST_IDS)))
	@$(MUTANTS_RUN) baseline $(MUTANT_TEST_IDS)

MUTANT_RUN_IDS := $(filter-out $(MUTANT_EQ_IDS),$(MUTANT_IDS))
# A test entry waits for the baseline; a proof names no test and starts at once.
$(addprefix mutant.,$(MUTANT_RUN_IDS)): mutant.%: mutants-baseline
$(addprefix mutant.,$(MUTANT_EQ_IDS)): mutant.%: mutants-check
mutant.%:
	@MUTANT_BUILD_JOBS=$(MUTANT_BUILD_JOBS) VERILATOR="$(VERILATOR)" SEED=$(SEED) \
	  BUILD_TIMEOUT=$(BUILD_TIMEOUT) TEST_TIMEOUT=$(TEST_TIMEOUT) $(MUTANTS_RUN) run $*

mutants: $(addprefix mutant.,$(MUTANT_EQ_IDS) $(MUTANT_RUN_IDS))
	@$(MUTANTS_RUN) summary
