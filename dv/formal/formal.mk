# make formal: unbounded proofs of small control blocks with SymbiYosys (doc/formal.rst).
# Every folder dv/formal/<block>/ holds a wrapper with the properties and <block>.sby; every task
# of its [tasks] section is one proof job <block>.<task>, run in build/formal/<block>_<task>/.
# A job passes only when sby ends with PASS in prove mode and its log reports an unbounded proof
# (k-induction or abc pdr). A failed proof, an undecided one (UNKNOWN, TIMEOUT), an sby error or a
# missing tool fails the target. The summary goes to build/formal/results.txt.
#
#   make formal [FORMAL_JOBS="rr_arb.n3_ind ..."]

# Defaults of the root Makefile, for a run of this file on its own.
BUILD ?= build
YOSYS ?= yosys
hash ?= \#
SBY ?= sby
# Wall-clock limit in seconds of one proof job (each .sby file also sets its own timeout).
FORMAL_TIMEOUT ?= 300
# Tools the proofs run: sby, Yosys with read_slang, the SMT solvers and ABC.
FORMAL_TOOLS := $(SBY) $(YOSYS) yosys-smtbmc yices-smt2 bitwuzla yosys-abc
FORMAL_DIR := $(BUILD)/formal

FORMAL_BLOCKS := $(patsubst dv/formal/%/,%,$(sort $(dir $(wildcard dv/formal/*/*.sby))))
# Task names of one .sby file: first word of each line of its [tasks] section.
fv_tasks = $(shell awk '/^\[/ { s = ($$0 == "[tasks]"); next } \
  s && NF && !/^$(hash)/ { print $$1 }' dv/formal/$(1)/$(1).sby)
FORMAL_JOBS ?= $(foreach b,$(FORMAL_BLOCKS),$(addprefix $(b).,$(call fv_tasks,$(b))))
fv_block = $(word 1,$(subst ., ,$(1)))
fv_task = $(word 2,$(subst ., ,$(1)))
fv_dir = $(FORMAL_DIR)/$(call fv_block,$(1))_$(call fv_task,$(1))

.PHONY: formal
# Each job target always succeeds and records PASS or FAIL; the summary decides.
formal.%:
	@d=$(call fv_dir,$*); \
	rm -rf $$d; \
	mkdir -p $(FORMAL_DIR); \
	reason=""; \
	for t in $(FORMAL_TOOLS); do \
	  command -v $$t > /dev/null 2>&1 || reason="$${reason:+$$reason, }missing tool $$t"; \
	done; \
	start=$$(date +%s); \
	if [ -z "$$reason" ]; then \
	  rc=0; \
	  TMPDIR=/tmp TERM=$${TERM:-dumb} timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$d \
	    dv/formal/$(call fv_block,$*)/$(call fv_block,$*).sby $(call fv_task,$*) \
	    > $(FORMAL_DIR)/$(call fv_block,$*)_$(call fv_task,$*).log 2>&1 || rc=$$?; \
	  status=$$(cat $$d/status 2>/dev/null | awk '{ print $$1 }' || true); \
	  if [ $$rc -eq 124 ]; then \
	    reason="no result within $(FORMAL_TIMEOUT) s"; \
	  elif [ $$rc -ne 0 ] || [ "$$status" != "PASS" ]; then \
	    reason="sby status $${status:-none}, exit status $$rc"; \
	  elif ! grep -qE '^mode prove' $$d/config.sby; then \
	    reason="not a prove task"; \
	  elif ! grep -qE 'summary: (successful proof by k-induction|engine_0 \(abc pdr\) returned PASS)' \
	       $$d/logfile.txt; then \
	    reason="no unbounded proof in the log"; \
	  fi; \
	fi; \
	secs=$$(( $$(date +%s) - start )); \
	if [ -z "$$reason" ]; then \
	  line="PASS $* ($${secs} s)"; \
	else \
	  line="FAIL $* ($$reason)"; \
	fi; \
	mkdir -p $$d; \
	echo "$$line" > $$d/result; \
	echo "$$line"; \
	if [ -n "$$reason" ] && [ -f $(FORMAL_DIR)/$(call fv_block,$*)_$(call fv_task,$*).log ]; then \
	  echo "---- $(FORMAL_DIR)/$(call fv_block,$*)_$(call fv_task,$*).log"; \
	  grep -E 'summary|ERROR|error' $(FORMAL_DIR)/$(call fv_block,$*)_$(call fv_task,$*).log \
	    | tail -n 40 || true; \
	fi

# make -j starts the longest proofs (pdr, 40 to 95 s in a parallel run) first; the summary keeps
# the order of FORMAL_JOBS.
FORMAL_FIRST := tcm_port_mux.p4_pdr rr_arb.n5_pdr tcm_port_mux.p3_pdr rr_arb.n3_pdr
FORMAL_ORDER = $(filter $(FORMAL_FIRST),$(FORMAL_JOBS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_JOBS))
formal: $(addprefix formal.,$(FORMAL_ORDER))
	@mkdir -p $(FORMAL_DIR); \
	: > $(FORMAL_DIR)/results.txt; \
	for j in $(FORMAL_JOBS); do \
	  d=$(FORMAL_DIR)/$$(echo $$j | tr . _); \
	  if [ -f $$d/result ]; then cat $$d/result; else echo "FAIL $$j (no result)"; fi \
	    >> $(FORMAL_DIR)/results.txt; \
	done; \
	passed=$$(grep -c '^PASS' $(FORMAL_DIR)/results.txt || true); \
	failed=$$(grep -c '^FAIL' $(FORMAL_DIR)/results.txt || true); \
	echo "==== formal proofs ($(FORMAL_DIR)/results.txt)"; \
	cat $(FORMAL_DIR)/results.txt; \
	if [ -z "$(FORMAL_JOBS)" ]; then echo "no proof job found in dv/formal"; fi; \
	echo "$$passed proved, $$failed failed"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]
