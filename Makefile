# Idaho-SCP build: lint, unit tests and elaboration checks. Run every target from the repository
# root. make lint test elab is the check a change has to pass.
#
#   make lint                  Verilator -Wall and slang on every top of lint/tops.txt in both
#                              configurations, Verible format check, structural checks
#   make test [TESTS="a b"]    build and run the tests dv/unit/<name>/ (a name that is not a test
#                              selects every test named <name>_*); results in build/results.txt
#   make elab                  Yosys elaboration of every top: no latch, loop, undriven or
#                              multiply driven net; triplication of the control core survives
#                              synthesis
#   make formal                SymbiYosys proofs of the arbiters, the FIFO, the TCM port merge and
#                              the AXI manager's table of timed-out IDs (dv/formal)
#   make seu                   the single-event-upset campaign (dv/seu, doc/seu.rst; outside CI)
#   make synth [SYNTH_TOP=t]   OpenROAD-flow-scripts synthesis and timing report (syn/synth.mk)
#   make clean
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules --output-sync=target
.SUFFIXES:
.DEFAULT_GOAL := all

BUILD := build
# Fixed seed of the unit tests (random reset values and $urandom).
SEED ?= 1
# Wall-clock limits in seconds of one test build and one test run (each testbench also has a
# cycle watchdog).
BUILD_TIMEOUT ?= 1200
TEST_TIMEOUT ?= 600

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys

hash := \#
comma := ,

# ---------------------------------------------------------------------------------------------
# Tops: one line "<top> <list> [<list> ...]" each, stored as "top,list,list".
TOPS_FILE ?= lint/tops.txt
TOP_ENTRIES := $(shell sed -e 's/$(hash).*//' $(TOPS_FILE) | \
  awk 'NF { $$1 = $$1; gsub(/ /, ","); print }')
TOPS := $(foreach e,$(TOP_ENTRIES),$(firstword $(subst $(comma), ,$(e))))
top_lists = $(wordlist 2,1000,$(subst $(comma), ,$(filter $(1)$(comma)%,$(TOP_ENTRIES))))
top_fargs = $(addprefix -f ,$(call top_lists,$(1)))

# The two shipped configurations: the main one (no define) and bring-up.
BRINGUP_DEFINE := IDSCP_BRINGUP_MIN

# ---------------------------------------------------------------------------------------------
# lint
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --quiet lint/verilator.vlt
# slang with its default warnings; any warning fails (-Werror).
SLANG_LINT := $(SLANG) -q -Werror
VERIBLE_FLAGS := $(if $(wildcard .verible-format),--flagfile=.verible-format)
FORMAT_FILES = $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \) | sort)
# Every flop of the control core and of the context transfer queue is an idscp_tmr_reg.
TMR_ONLY_DIRS = $(wildcard rtl/ctrl_core rtl/ctq)
MAX_COLUMNS := 100

.PHONY: all lint lint-format lint-structure test elab elab-tmr clean
all: lint test elab

lint: $(addprefix lint.,$(TOPS)) lint-format lint-structure

lint.%:
	@echo "lint: $*"
	@$(VERILATOR_LINT) $(call top_fargs,$*) --top-module $*
	@$(VERILATOR_LINT) +define+$(BRINGUP_DEFINE) $(call top_fargs,$*) --top-module $*
	@$(SLANG_LINT) $(call top_fargs,$*) --top $*
	@$(SLANG_LINT) -D $(BRINGUP_DEFINE) $(call top_fargs,$*) --top $*

lint-format:
	@echo "lint: verible-verilog-format --verify"
	@fail=0; \
	for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --verify $$f > /dev/null 2>&1 || { \
	    echo "format: $$f would change" \
	         "(run $(VERIBLE_FORMAT) --inplace $(VERIBLE_FLAGS) $$f)"; \
	    fail=1; }; \
	done; \
	exit $$fail

lint-structure:
	@echo "lint: structure (TMR-only folders, line length)"
	@fail=0; \
	hits=$$(grep -rnE '^[^/]*\b(always_ff|always_latch|always[[:space:]]*@)' \
	  --include='*.sv' --include='*.svh' $(TMR_ONLY_DIRS) /dev/null || true); \
	if [ -n "$$hits" ]; then \
	  echo "$$hits"; \
	  echo "structure: rtl/ctrl_core and rtl/ctq hold no flops of their own;" \
	       "every register there is an idscp_tmr_reg instance"; \
	  fail=1; \
	fi; \
	long=$$(LC_ALL=C.UTF-8 grep -rnE --exclude-dir=__pycache__ '^.{$(shell echo $$(($(MAX_COLUMNS)+1))),}' rtl dv || true); \
	if [ -n "$$long" ]; then \
	  echo "$$long"; \
	  echo "structure: lines longer than $(MAX_COLUMNS) columns in rtl/ or dv/"; \
	  fail=1; \
	fi; \
	exit $$fail

include dv/tests/cases/programs.mk
# make formal: SymbiYosys proofs of small control blocks (dv/formal).
include dv/formal/formal.mk
# make seu: the single-event-upset campaign (dv/seu); its small sample is the test top_seu.
include dv/seu/seu.mk
# make synth: synthesis and timing of one top (not part of make lint test elab).
include syn/synth.mk
include dv/mutants/mutants.mk

# ---------------------------------------------------------------------------------------------
# test: a test dv/unit/<name>/ holds either tb.f (the testbench's own files) and rtl_lists (RTL
# file lists, one a line), with the top tb_<name>, or a file bench naming a shared bench dv/<b>/
# (tb.f, rtl_lists, top tb_<b>_tests) that is built once per configuration and runs the test
# with +test=<name>; optionally configs (server_main and/or bringup_min) and programs (the
# programs of dv/tests/cases it loads). Folders without rtl_lists or bench hold classes that
# several tests share.
UNITS := $(sort $(patsubst dv/unit/%/rtl_lists,%,$(wildcard dv/unit/*/rtl_lists)) \
  $(patsubst dv/unit/%/bench,%,$(wildcard dv/unit/*/bench)))
TESTS ?= $(UNITS)
SELECTED_UNITS := $(sort $(foreach t,$(TESTS),\
  $(or $(filter $(t),$(UNITS)),$(filter $(t)_%,$(UNITS)))))
unit_configs = $(or $(shell sed -e 's/$(hash).*//' dv/unit/$(1)/configs 2>/dev/null),server_main)
# Test ids: <unit>.<config>; each builds in build/unit/<unit>_<config>/.
TEST_IDS := $(foreach u,$(SELECTED_UNITS),$(addprefix $(u).,$(call unit_configs,$(u))))
t_unit = $(word 1,$(subst ., ,$(1)))
t_cfg = $(word 2,$(subst ., ,$(1)))
t_name = $(call t_unit,$(1))_$(call t_cfg,$(1))
t_dir = $(BUILD)/unit/$(call t_name,$(1))
t_defines = $(if $(filter bringup_min,$(call t_cfg,$(1))),+define+$(BRINGUP_DEFINE))
# Programs a top-level test runs (dv/unit/<name>/programs, built by dv/tests/cases/programs.mk).
t_programs = $(shell sed -e 's/$(hash).*//' dv/unit/$(call t_unit,$(1))/programs 2>/dev/null)
t_fargs = $(addprefix -f ,$(shell sed -e 's/$(hash).*//' dv/unit/$(call t_unit,$(1))/rtl_lists \
  2>/dev/null)) -f dv/unit/$(call t_unit,$(1))/tb.f
# Shared bench of a test (empty for a test with its own testbench), its build folder and stamp.
t_bench = $(shell sed -e 's/$(hash).*//' dv/unit/$(call t_unit,$(1))/bench 2>/dev/null)
t_bench_dir = $(if $(call t_bench,$(1)),$(BUILD)/bench/$(call t_bench,$(1))_$(call t_cfg,$(1)))
t_bench_stamp = $(if $(call t_bench,$(1)),$(call t_bench_dir,$(1))/build.ok)
# Bench build folder <b>_<config>: bench name, defines and file arguments.
b_name = $(patsubst %_bringup_min,%,$(patsubst %_server_main,%,$(1)))
b_defines = $(if $(filter %_bringup_min,$(1)),+define+$(BRINGUP_DEFINE))
b_fargs = $(addprefix -f ,$(shell sed -e 's/$(hash).*//' dv/$(call b_name,$(1))/rtl_lists \
  2>/dev/null)) -f dv/$(call b_name,$(1))/tb.f

# Elaboration-time parameter checks ($fatal in IDSCP_STATIC_ASSERT) stay errors under -Wno-fatal.
VERILATOR_TEST := $(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique \
  --x-initial unique -j 0 -Wno-lint -Wno-style -Werror-USERFATAL --timescale 1ns/1ps --quiet
# Top-level tests (top_*), whose bench holds the covergroups, build with --coverage-user: the
# covergroup and cover-property bins go to build/unit/<test>/coverage.dat (verilator_coverage
# reads it). Unit tests build without it (it costs about half again the build time).
t_coverage = $(if $(filter top_%,$(call t_unit,$(1))),--coverage-user)

# A shared bench is built once per configuration (with --coverage-user: the top-level benches
# hold the covergroups); its tests wait for the build. A failed build leaves no stamp and every
# test of the bench reports it. FORCE: rebuilt in every make run (Verilator rebuilds only what
# changed).
.PHONY: FORCE
FORCE:
# The build holds the bench's lock exclusively and every run of one of its tests holds it shared,
# so make runs started side by side never rebuild a bench under a running test.
$(BUILD)/bench/%/build.ok: FORCE
	@mkdir -p $(@D); \
	echo "build bench $*"; \
	flock $(@D)/lock sh -c 'rm -f $@; \
	  if timeout $(BUILD_TIMEOUT) $(VERILATOR_TEST) --coverage-user $(call b_defines,$*) \
	       --Mdir $(@D)/obj $(call b_fargs,$*) --top-module tb_$(call b_name,$*)_tests -o Vtb \
	       > $(@D)/build.log 2>&1; then touch $@; fi'
TEST_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+quiet

# A test passes when its simulation exits 0 and its last output line is TEST PASSED (the lines
# Verilator itself prints, starting with "- ", are not test output). Each test target always
# succeeds and records PASS or FAIL; the summary decides.
.SECONDEXPANSION:
test.%: $$(call t_bench_stamp,$$*)
	@d=$(call t_dir,$*); \
	rm -f $$d/result $$d/run.log; \
	mkdir -p $$d; \
	reason=""; \
	progs="$(addprefix sw.,$(call t_programs,$*))"; \
	if [ -n "$$progs" ] && ! flock $(BUILD)/sw.lock $(MAKE) --no-print-directory $$progs \
	     > $$d/sw.log 2>&1; then \
	  reason="program build failed"; \
	elif [ -n "$(call t_bench,$*)" ] && [ ! -f "$(call t_bench_stamp,$*)" ]; then \
	  reason="bench build failed or timed out"; \
	elif [ -z "$(call t_bench,$*)" ] && ! timeout $(BUILD_TIMEOUT) $(VERILATOR_TEST) \
	     $(call t_coverage,$*) $(call t_defines,$*) --Mdir $$d/obj $(call t_fargs,$*) \
	     --top-module tb_$(call t_unit,$*) -o Vtb > $$d/build.log 2>&1; then \
	  reason="build failed or timed out"; \
	else \
	  rc=0; \
	  bin="$(if $(call t_bench,$*),$(call t_bench_dir,$*)/obj/Vtb +test=$(call t_unit,$*), \
	    $$d/obj/Vtb)"; \
	  $(if $(call t_bench,$*),flock -s $(call t_bench_dir,$*)/lock) \
	    timeout $(TEST_TIMEOUT) $$bin $(TEST_PLUSARGS) +verilator+coverage+file+$$d/coverage.dat \
	    > $$d/run.log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^- ' $$d/run.log | tail -n 1 || true); \
	  if [ $$rc -ne 0 ]; then \
	    reason="exit status $$rc"; \
	  elif [ "$$last" != "TEST PASSED" ]; then \
	    reason="last line is not TEST PASSED"; \
	  fi; \
	fi; \
	if [ -z "$$reason" ]; then \
	  echo "PASS $(call t_name,$*)" > $$d/result; \
	  echo "PASS $(call t_name,$*)"; \
	else \
	  echo "FAIL $(call t_name,$*) ($$reason)" > $$d/result; \
	  echo "FAIL $(call t_name,$*) ($$reason)"; \
	  case "$$reason" in \
	    program*) echo "---- $$d/sw.log"; tail -n 40 $$d/sw.log ;; \
	    bench*) echo "---- $(call t_bench_dir,$*)/build.log"; \
	      tail -n 80 $(call t_bench_dir,$*)/build.log ;; \
	    build*) echo "---- $$d/build.log"; tail -n 80 $$d/build.log ;; \
	    *) echo "---- $$d/run.log"; tail -n 200 $$d/run.log ;; \
	  esac; \
	fi

test: $(addprefix test.,$(TEST_IDS))
	@mkdir -p $(BUILD); \
	: > $(BUILD)/results.txt; \
	for d in $(foreach i,$(TEST_IDS),$(call t_dir,$(i))); do \
	  if [ -f $$d/result ]; then cat $$d/result; else echo "FAIL $${d##*/} (no result)"; fi \
	    >> $(BUILD)/results.txt; \
	done; \
	passed=$$(grep -c '^PASS' $(BUILD)/results.txt || true); \
	failed=$$(grep -c '^FAIL' $(BUILD)/results.txt || true); \
	echo "==== unit tests (build/results.txt)"; \
	cat $(BUILD)/results.txt; \
	if [ -z "$(TEST_IDS)" ]; then echo "no test selected (TESTS=\"$(TESTS)\")"; fi; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test-summary.txt; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]

# ---------------------------------------------------------------------------------------------
# elab: Yosys reads each top (both configurations) with SYNTHESIS defined. check -assert fails on
# combinational loops, multiple drivers and undriven cell inputs; the select fails on any latch
# (the clock-gate model has none: it samples its enable on the falling clock edge). read_slang
# drives a variable that nothing assigns with a constant X through a buffer cell, which check
# does not report; the awk line finds such buffers in the elaborated netlist.
YOSYS_CHECKS := proc; flatten; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr
find_x_drivers = awk '/^ *cell \$$buf /{buf=1} buf && /connect \\A [0-9]+.x+$$/{x=1} \
  buf && x && /connect \\Y /{print "undriven (X-driven): " $$3; n++} /^ *end$$/{buf=0; x=0} \
  END{exit n > 0}'

elab: $(addprefix elab.,$(TOPS)) elab-tmr

# Triplication survives synthesis: Yosys synthesizes and flattens the control core (both
# configurations) and lint/tmr_check.py finds three flops for every bit of every idscp_tmr_reg
# and no other flop.
TMR_TOPS := idscp_cc_core
elab-tmr: $(addprefix elab-tmr.,$(TMR_TOPS))

elab-tmr.%:
	@mkdir -p $(BUILD)/elab
	@for cfg in main bringup_min; do \
	  log=$(BUILD)/elab/tmr.$*.$$cfg; \
	  def=$$([ $$cfg = main ] || echo "-D $(BRINGUP_DEFINE)"); \
	  echo "elab: triplication of $* ($$cfg)"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $$log.log -p "read_slang -D SYNTHESIS $$def \
	    $(call top_fargs,$*) --top $*; hierarchy -top $*; synth -flatten -top $*; \
	    write_json $$log.json" > /dev/null 2>&1 || { \
	    echo "elab: synthesis of $* ($$cfg) failed, see $$log.log"; exit 1; }; \
	  python3 lint/tmr_check.py $$log.json $* || exit 1; \
	done

elab.%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $*"
	@for cfg in main bringup_min; do \
	  if [ $$cfg = main ]; then log=$(BUILD)/elab/$*; def=""; \
	  else log=$(BUILD)/elab/$*.$$cfg; def="-D $(BRINGUP_DEFINE)"; fi; \
	  TMPDIR=/tmp $(YOSYS) -q -l $$log.log -p "read_slang -D SYNTHESIS $$def \
	    $(call top_fargs,$*) --top $*; hierarchy -top $*; $(YOSYS_CHECKS); \
	    write_rtlil $$log.il" > /dev/null 2>&1 || { \
	    echo "elab: $* ($$cfg) failed, see $$log.log"; grep -E 'ERROR|Warning' $$log.log; \
	    exit 1; }; \
	  $(find_x_drivers) $$log.il || { echo "elab: $* ($$cfg) has undriven signals"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
