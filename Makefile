# Idaho-SCP build: lint, unit tests and elaboration checks. Run every target from the repository
# root. make lint test elab is the check a change has to pass.
#
#   make lint                  Verilator -Wall and slang on every top of lint/tops.txt in both
#                              configurations, Verible format check, structural checks
#   make test [TESTS="a b"]    build and run the tests dv/unit/<name>/ (a name that is not a test
#                              selects every test named <name>_*); results in build/results.txt
#   make coverage              line and branch coverage of rtl/ (goal 90 %) and the cover-point
#                              bins (goal every bin), from the coverage data of the last make
#                              test (or of the tests TESTS selects); report in
#                              build/coverage/report.txt; fails on a missed goal
#   make elab                  Yosys elaboration of every top: no latch, loop, undriven or
#                              multiply driven net; triplication of the TMR-only units
#                              (TMR_ONLY) survives synthesis
#   make formal                SymbiYosys proofs of the arbiters, the FIFO, the TCM port merge and
#                              the AXI manager's table of timed-out IDs (dv/formal)
#   make seu                   the single-event-upset campaign (dv/seu, doc/seu.rst; outside CI)
#   make synth [SYNTH_TOP=t]   OpenROAD-flow-scripts synthesis and timing report (syn/synth.mk)
#   make pnr                   layout of the bring-up configuration and its sign-off checks
#                              (syn/pnr.mk; outside CI)
#   make budgets               port budgets of the layout parts from the bring-up complex's
#                              synthesis (syn/pnr.mk, syn/gen_budgets.tcl; outside CI)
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
# cycle watchdog). The longest runs are near 600 s on the server-main bench with line coverage
# (top_rand_cmp about 580 s of one core; top_stream reached 600 s in a CI run). A test whose
# folder holds a file run_limit runs under the number of seconds in it when that is larger (its
# reason in the file's second line).
BUILD_TIMEOUT ?= 1200
TEST_TIMEOUT ?= 1200

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys

hash := \#
comma := ,
empty :=
space := $(empty) $(empty)

# ---------------------------------------------------------------------------------------------
# Tops: one line "<top> <list> [<list> ...]" each, stored as "top,list,list".
TOPS_FILE ?= lint/tops.txt
TOP_ENTRIES := $(shell sed -e 's/$(hash).*//' $(TOPS_FILE) | \
  awk 'NF { $$1 = $$1; gsub(/ /, ","); print }')
TOPS := $(foreach e,$(TOP_ENTRIES),$(firstword $(subst $(comma), ,$(e))))
top_lists = $(wordlist 2,1000,$(subst $(comma), ,$(filter $(1)$(comma)%,$(TOP_ENTRIES))))
top_fargs = $(addprefix -f ,$(call top_lists,$(1)))
# The complex first: make -j starts the longest lint and elaboration jobs first.
TOPS_BY_SIZE := $(filter idscp_top%,$(TOPS)) $(filter-out idscp_top%,$(TOPS))

# The two shipped configurations: the main one (no define) and bring-up.
BRINGUP_DEFINE := IDSCP_BRINGUP_MIN

# ---------------------------------------------------------------------------------------------
# lint
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --quiet lint/verilator.vlt
# slang with its default warnings; any warning fails (-Werror).
SLANG_LINT := $(SLANG) -q -Werror
VERIBLE_FLAGS := $(if $(wildcard .verible-format),--flagfile=.verible-format)
FORMAT_FILES = $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \) | sort)
# Triplicated units: every flop of these folders and files is an idscp_tmr_reg or a synchronizer
# stage of a crossing cell (idscp_sync, idscp_reset_sync, the stages of idscp_cdc_handshake).
# lint-structure finds no process of their own in them; elab-tmr synthesizes the tops that
# tmr_top.<path> names for each and lint/tmr_check.py finds three copies of every register bit
# and no flop but those copies and the synchronizer stages. One list for both checks, extended
# as each unit's triplication lands (the tops of the units to come are defined below):
# rtl/wdt rtl/runctl rtl/emu rtl/intc rtl/regbus/idscp_rb_status.sv rtl/regbus/idscp_rb_priv.sv
# (the register bus's private segment and status block; its shared part stays plain).
TMR_ONLY := rtl/ctrl_core rtl/ctq rtl/wdt rtl/emu rtl/intc rtl/runctl rtl/regbus/idscp_rb_status.sv \
  rtl/regbus/idscp_rb_priv.sv rtl/regbus/idscp_rb_queue.sv
tmr_top.rtl/ctrl_core := idscp_cc_core
tmr_top.rtl/ctq := idscp_ctq_top
tmr_top.rtl/wdt := idscp_wdt_top
tmr_top.rtl/runctl := idscp_rc_top
tmr_top.rtl/emu := idscp_emu_top
tmr_top.rtl/intc := idscp_intc_top
tmr_top.rtl/regbus/idscp_rb_status.sv := idscp_rb_status
tmr_top.rtl/regbus/idscp_rb_priv.sv := idscp_rb_priv
# The private segment's queues are checked inside the private segment's top.
tmr_top.rtl/regbus/idscp_rb_queue.sv := idscp_rb_priv
# The supervision units among them, by the names of the fault-injection generator
# (dv/seu/gen_seu_targets.py, SUP_UNITS): the sample of top_seu_sup draws from these.
seu_unit.rtl/wdt := wdt
seu_unit.rtl/runctl := rc
seu_unit.rtl/emu := emu
seu_unit.rtl/intc := intc
seu_unit.rtl/regbus/idscp_rb_status.sv := status
seu_unit.rtl/regbus/idscp_rb_priv.sv := priv
MAX_COLUMNS := 100

.PHONY: all lint lint-format lint-structure test coverage elab elab-tmr clean
all: lint test elab

lint: $(addprefix lint.,$(TOPS_BY_SIZE)) lint-format lint-structure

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
	@echo "lint: structure (TMR-only folders and files: $(TMR_ONLY); line length)"
	@fail=0; \
	for p in $(TMR_ONLY); do \
	  [ -e $$p ] || { echo "structure: $$p (TMR_ONLY) does not exist"; fail=1; }; \
	done; \
	hits=$$(grep -rnE '^[^/]*\b(always_ff|always_latch|always[[:space:]]*@)' \
	  --include='*.sv' --include='*.svh' $(TMR_ONLY) /dev/null 2>/dev/null || true); \
	if [ -n "$$hits" ]; then \
	  echo "$$hits"; \
	  echo "structure: the TMR-only folders and files hold no flops of their own;" \
	       "every register there is an idscp_tmr_reg instance (synchronizers: the common cells)"; \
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
# make seu: the single-event-upset campaign (dv/seu); its small samples are the tests top_seu_*.
include dv/seu/seu.mk
# make synth: synthesis and timing of one top (not part of make lint test elab).
include syn/synth.mk
# make pnr: layout of the bring-up configuration and its sign-off checks (outside CI).
include syn/pnr.mk
# make gls: gate-level checks of the synthesized bring-up netlist in Icarus Verilog (outside CI).
include dv/gls/gls.mk
include dv/mutants/mutants.mk

# ---------------------------------------------------------------------------------------------
# test: a test dv/unit/<name>/ holds either tb.f (the testbench's own files) and rtl_lists (RTL
# file lists, one a line), with the top tb_<name>, or a file bench naming a shared bench dv/<b>/
# (tb.f, rtl_lists, top tb_<b>_tests) that is built once per configuration and runs the test
# with +test=<name>; optionally configs (server_main and/or bringup_min) and programs (the
# programs of dv/tests/cases it loads). Folders without rtl_lists or bench hold classes that
# several tests share.
#
# Known-issue mark: a file dv/unit/<name>/known_issue. Its first line is the README's known issue
# that the test shows; a line "check: <check>" names the one failing check it covers (a name of
# letters, digits and underscores). A marked test that fails is recorded as KNOWN, and counted
# apart, only when that check is its only failure: the simulation exited with status 1 after its
# final verdict line (TEST FAILED: ...), followed only by the simulator's own end-of-run lines;
# every error line ("[<time>] ERROR <id>: ...") contains "check <check>:" and there is at least
# one; no simulator error, fatal or warning line (an assertion) comes before the verdict. Any
# other failure of a marked test is a FAIL: a build failure, a wall-clock time-out (exit status
# 124), a crash, an assertion, another check, a missing verdict line, a mark without a check.
# A marked test that passes counts as passed (the mark is then to be removed with the known
# issue). The tests of NO_MARK_TESTS never take a mark: one that has a known_issue file fails.
UNITS := $(sort $(patsubst dv/unit/%/rtl_lists,%,$(wildcard dv/unit/*/rtl_lists)) \
  $(patsubst dv/unit/%/bench,%,$(wildcard dv/unit/*/bench)))
# Tests whose failure always fails make test: the fault-injection samples of the control core and
# of the supervision units (an upset of a triplicated unit that changes a result, loses or
# invents a record, an interrupt or a time-out is a failure of the design's protection).
NO_MARK_TESTS := top_seu_ctrl top_seu_sup
# Cover test of a known-issue mark ($(1) the mark, $(2) the run log): prints nothing when the
# log's only failure is the mark's check, else the reason it is not (see above).
known_cover = check=$$(sed -n 's/^check: *//p' $(1) | head -n 1); \
  if ! [[ "$$check" =~ ^[A-Za-z0-9_]+$$ ]]; then echo "the known-issue mark names no check"; \
  else awk -v chk="check $$check:" ' \
    /^- / { next } \
    verdict && !fatal && /^(\[[^]]*\] )?%Fatal: / { fatal = 1; next } \
    verdict && (/^%Error: .*Verilog \$$stop$$/ || /^Aborting\.\.\.$$/) { next } \
    verdict { after = 1; next } \
    /^TEST FAILED: / { verdict = 1; next } \
    /%(Error|Fatal|Warning)/ { sim = 1 } \
    /^\[[^]]*\] ERROR / { errors++; if (index($$0, chk) == 0) other++ } \
    END { \
      if (!verdict || after) print "no final verdict line"; \
      else if (sim) print "a simulator error or assertion before the verdict"; \
      else if (errors == 0) print "no error line of check " substr(chk, 7, length(chk) - 7); \
      else if (other) print other " error line(s) of other checks"; \
    }' $(2); fi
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
# Every test model records coverage (make coverage): --coverage-user (covergroups, cover
# properties) and, in every build but the fault-injection bench (see LINE_COVERAGE),
# --coverage-line (statement blocks and the branches of if, case and ?:); the control file
# lint/coverage.vlt keeps the testbenches (dv/) uninstrumented. Each test writes
# build/unit/<test>/coverage.dat. --output-split-cfuncs splits Verilator's large evaluation
# functions (one of 14,000 lines in the top-level bench), which gcc compiles much faster.
VERILATOR_TEST := $(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique \
  --x-initial unique -j 0 -Wno-lint -Wno-style -Werror-USERFATAL --timescale 1ns/1ps --quiet \
  --coverage-user lint/coverage.vlt --output-split-cfuncs 2000
LINE_COVERAGE := --coverage-line
# Compiler cache: when ccache is installed (.ci/run installs it), every C++ compile of a Verilator
# build goes through it (Verilator's OBJCACHE). ccache returns an object only for the same
# preprocessed source, compiler and options, so every model is the one a build without it makes.
# A mutant build (make mutants) differs from the test build of the same bench in the few files
# that hold the mutated module and recompiles only those (m02 on the D-cache bench in bring-up,
# dv/mutants/run_mutants.py run m02 after the bench's test build: 3 of 49 files compiled, 24 CPU
# seconds with its run, against 196 for the bench build alone without cached objects); the
# run-time objects that the shared benches and the mutant trees compile are compiled once. The cache is ccache's own folder (~/.cache/ccache, or
# CCACHE_DIR), shared by every build on the machine: a later run, in any clone, recompiles only
# the models whose generated code changed.
CCACHE ?= $(shell command -v ccache 2> /dev/null)
export OBJCACHE := $(CCACHE)
# The fault-injection bench (tests top_seu_*, and the make seu campaign) records its covergroups but
# not line coverage: its one run is the longest job of make test (390 CPU seconds), line
# coverage lengthens it by about half (600 s, over TEST_TIMEOUT), and the points that it alone
# reached were few (doc/testplan.rst, Coverage).
NO_LINE_COVERAGE_BENCHES := seu
b_line_coverage = $(if $(filter $(NO_LINE_COVERAGE_BENCHES),$(call b_name,$(1))),,$(LINE_COVERAGE))

# Verilator's run-time library (verilated.cpp and its coverage, covergroup, timing and thread
# parts) is the same in every test model: it is compiled once, from a minimal model built with
# the same options in build/vlib, and every unit-test build links that archive instead of
# compiling its own copy (about 15 CPU seconds saved per build). VLIB_OBJS is the minimal model's
# VM_GLOBAL_FAST list (the rule checks it); the unit-test builds empty their own. The shared
# benches, on the critical path, compile their own copy alongside their model and do not wait for
# the archive.
VLIB_DIR := $(BUILD)/vlib
VLIB := $(VLIB_DIR)/libverilated.a
VLIB_OBJS := verilated verilated_cov verilated_covergroup verilated_timing verilated_threads
VLIB_LINK := -MAKEFLAGS VM_GLOBAL_FAST= -MAKEFLAGS VM_GLOBAL_SLOW= $(abspath $(VLIB))
$(VLIB): Makefile lint/coverage.vlt $(wildcard $(shell command -v $(VERILATOR)))
	@mkdir -p $(@D); \
	echo "build Verilator run-time library"; \
	rm -rf $(@D)/obj $@; \
	printf '%s\n' 'module tb_vlib;' '  initial begin' '    #1;' '    $$finish;' '  end' \
	  'endmodule' > $(@D)/tb_vlib.sv; \
	timeout $(BUILD_TIMEOUT) $(VERILATOR_TEST) $(LINE_COVERAGE) --Mdir $(@D)/obj $(@D)/tb_vlib.sv \
	  --top-module tb_vlib -o Vtb > $(@D)/build.log 2>&1 || { \
	  echo "vlib: build failed, see $(@D)/build.log"; tail -n 40 $(@D)/build.log; exit 1; }; \
	objs=$$(sed -n '/^VM_GLOBAL_FAST += /,/^$$/p' $(@D)/obj/Vtb_vlib_classes.mk | \
	  sed -e '1d' -e 's/\\//' | xargs); \
	if [ "$$objs" != "$(VLIB_OBJS)" ]; then \
	  echo "vlib: Verilator's run-time objects are '$$objs', the Makefile expects" \
	       "'$(VLIB_OBJS)'"; exit 1; fi; \
	ar rcs $@.tmp $(addprefix $(@D)/obj/,$(addsuffix .o,$(VLIB_OBJS))); \
	mv $@.tmp $@

# C++ optimization of the models: the shared benches but those of O0_BENCHES, and the unit tests
# of UNIT_OPT_TESTS, whose runs are long (cc_directed: 8 s at -Os, 54 s at -O0), keep Verilator's
# -Os; every other unit test is compiled at -O0, which about halves its build (one D-cache test
# with its own build: 41 CPU seconds against 97) and keeps its run under 25 s.
UNIT_OPT_TESTS := cc_directed cc_random ctq emu intc runctl tcm
t_opt = $(if $(filter $(UNIT_OPT_TESTS),$(call t_unit,$(1))),,-MAKEFLAGS OPT_FAST=-O0)
# Shared benches compiled at -O0 like the unit tests: the D-cache bench (dv/dc) holds the bodies of
# every D-cache test, whose tasks land in one 8.6 MB C++ file; at -Os its build did not finish in
# BUILD_TIMEOUT on the shared machine, at -O0 it took 170 CPU seconds per configuration.
O0_BENCHES := dc
b_opt = $(if $(filter $(O0_BENCHES),$(call b_name,$(1))),-MAKEFLAGS OPT_FAST=-O0)
# Unit tests build with at most UNIT_BUILD_JOBS C++ compiles at a time (-j: an explicit
# --build-jobs in VERILATOR takes precedence; their builds are not on the critical path, and this
# bounds the memory of a parallel run) and build and run at a lower CPU
# priority (UNIT_NICE): in make -j the shared bench builds and the top-level runs, the critical
# path, get the cores first and the unit tests fill the rest.
UNIT_BUILD_JOBS ?= 4
UNIT_NICE ?= 10
# The fault-injection bench's build and its long run are the critical path; the top-level bench
# builds run at BENCH_NICE, between it and the unit tests (their tests finish minutes earlier).
BENCH_NICE ?= 5
CRITICAL_BENCHES := seu
b_nice = $(if $(filter $(CRITICAL_BENCHES),$(call b_name,$(1))),0,$(BENCH_NICE))

# A shared bench is built once per configuration; its tests wait for the build. A failed build
# leaves no stamp and every test of the bench reports it. FORCE: rebuilt in every make run
# (Verilator rebuilds only what changed).
.PHONY: FORCE
FORCE:
# The build holds the bench's lock exclusively and every run of one of its tests holds it shared,
# so make runs started side by side never rebuild a bench under a running test.
$(BUILD)/bench/%/build.ok: FORCE
	@mkdir -p $(@D); \
	echo "build bench $*"; \
	flock $(@D)/lock sh -c 'rm -f $@; \
	  if nice -n $(call b_nice,$*) timeout $(BUILD_TIMEOUT) $(VERILATOR_TEST) \
	       $(call b_line_coverage,$*) $(call b_opt,$*) $(call b_defines,$*) \
	       --Mdir $(@D)/obj $(call b_fargs,$*) --top-module tb_$(call b_name,$*)_tests -o Vtb \
	       > $(@D)/build.log 2>&1; then touch $@; \
	  else echo "build exit status $$? (124: timed out after $(BUILD_TIMEOUT) s)" >> $(@D)/build.log; fi'
TEST_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+quiet

# A test passes when its simulation exits 0 and its last output line is TEST PASSED (the lines
# Verilator itself prints, starting with "- ", are not test output). Each test target always
# succeeds and records PASS or FAIL; the summary decides.
.SECONDEXPANSION:
test.%: $$(call t_bench_stamp,$$*) $$(if $$(call t_bench,$$*),,$(VLIB))
	@d=$(call t_dir,$*); \
	rm -f $$d/result $$d/run.log $$d/coverage.dat; \
	mkdir -p $$d; \
	reason=""; \
	progs="$(addprefix sw.,$(call t_programs,$*))"; \
	if [ -n "$$progs" ] && ! flock $(BUILD)/sw.lock $(MAKE) --no-print-directory $$progs \
	     > $$d/sw.log 2>&1; then \
	  reason="program build failed"; \
	elif [ -n "$(call t_bench,$*)" ] && [ ! -f "$(call t_bench_stamp,$*)" ]; then \
	  reason="bench build failed or timed out"; \
	elif [ -z "$(call t_bench,$*)" ] && { nice -n $(UNIT_NICE) timeout $(BUILD_TIMEOUT) \
	     $(VERILATOR_TEST) $(LINE_COVERAGE) -j $(UNIT_BUILD_JOBS) $(VLIB_LINK) \
	     $(call t_opt,$*) \
	     $(call t_defines,$*) --Mdir $$d/obj $(call t_fargs,$*) \
	     --top-module tb_$(call t_unit,$*) -o Vtb > $$d/build.log 2>&1; brc=$$?; \
	     [ $$brc -ne 0 ]; }; then \
	  if [ $$brc -eq 124 ]; then reason="build timed out after $(BUILD_TIMEOUT) s"; \
	  else reason="build failed, exit status $$brc"; fi; \
	else \
	  rc=0; \
	  tlim=$(TEST_TIMEOUT); lim=dv/unit/$(call t_unit,$*)/run_limit; \
	  if [ -f $$lim ]; then l=$$(head -n 1 $$lim); \
	    case "$$l" in ''|*[!0-9]*) echo "test: $$lim: first line is not a number"; exit 1;; esac; \
	    if [ $$l -gt $$tlim ]; then tlim=$$l; fi; fi; \
	  bin="$(if $(call t_bench,$*),$(call t_bench_dir,$*)/obj/Vtb +test=$(call t_unit,$*), \
	    $$d/obj/Vtb)"; \
	  $(if $(call t_bench,$*),flock -s $(call t_bench_dir,$*)/lock,nice -n $(UNIT_NICE)) \
	    timeout $$tlim $$bin $(TEST_PLUSARGS) +verilator+coverage+file+$$d/coverage.dat \
	    > $$d/run.log 2>&1 || rc=$$?; \
	  last=$$(grep -v '^- ' $$d/run.log | tail -n 1 || true); \
	  if [ $$rc -ne 0 ]; then \
	    reason="exit status $$rc"; \
	  elif [ "$$last" != "TEST PASSED" ]; then \
	    reason="last line is not TEST PASSED"; \
	  fi; \
	fi; \
	known=dv/unit/$(call t_unit,$*)/known_issue; \
	uncovered=""; \
	if [ -f $$known ] && [ -n "$(filter $(call t_unit,$*),$(NO_MARK_TESTS))" ]; then \
	  reason="$${reason:+$$reason; }a known-issue mark is not allowed for this test"; \
	  uncovered="no mark allowed"; \
	elif [ -n "$$reason" ] && [ -f $$known ]; then \
	  case "$$reason" in \
	    "exit status 1") uncovered=$$($(call known_cover,$$known,$$d/run.log)) ;; \
	    "exit status 124") uncovered="a wall-clock time-out is never a known issue" ;; \
	    *) uncovered="only a failing check at the final verdict can be a known issue" ;; \
	  esac; \
	fi; \
	if [ -z "$$reason" ]; then \
	  echo "PASS $(call t_name,$*)" > $$d/result; \
	  echo "PASS $(call t_name,$*)"; \
	elif [ -f $$known ] && [ -z "$$uncovered" ]; then \
	  echo "KNOWN $(call t_name,$*) ($$reason; known issue: $$(head -n 1 $$known))" > $$d/result; \
	  cat $$d/result; \
	else \
	  if [ -f $$known ] && [ "$$uncovered" != "no mark allowed" ]; then \
	    reason="$$reason; not the known issue's check: $$uncovered"; \
	  fi; \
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

# Order in which make -j starts the tests (build/results.txt keeps the order of TEST_IDS). The
# critical path of a parallel run is a shared bench build followed by its longest test, so the
# longest chains start first: the fault-injection samples (netlist, bench build, runs of a few
# minutes), then the top-level tests, longest run first, then the unit tests, longest build
# first. Names without % are tests, with % patterns; the tests not named keep their order.
TEST_FIRST := top_seu_array top_seu_ctrl top_seu_sup top_rand_cmp top_ipc4 top_rand_mt top_rand_cc top_ipc top_stream top_emu \
  top_crc_ext top_dbg top_intc top_ctq top_% rb_fabric cmp_% dc_% cc_% intc emu tcm
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
TEST_ORDER := $(call uniq,$(foreach p,$(TEST_FIRST),\
  $(filter $(if $(findstring %,$(p)),$(p),$(p).%),$(TEST_IDS))) $(TEST_IDS))

# make -j starts, in one pass over the prerequisites, every target that can start, waiting for a
# free job slot before each; a target whose prerequisites were still being made when the pass
# reached it waits for the next pass, which begins only when this one has started everything
# else. In one make the tests of a shared bench would therefore start only after every unit test,
# elaboration and lint job had started, though they are the critical path. The tests of each
# shared bench and configuration run in a make of their own (test-bench.<bench>_<config>, sharing
# the job slots through the job server): its first pass starts the bench build, its second the
# tests, as soon as the build is done, in the order of TEST_ORDER. The unit tests, which wait for
# the run-time library, run in one more (test-units), so that they start beside the elaboration
# and lint jobs of the same make instead of after them.
t_bench_key = $(notdir $(call t_bench_dir,$(1)))
BENCH_TEST_IDS := $(foreach i,$(TEST_ORDER),$(if $(call t_bench,$(i)),$(i)))
UNIT_TEST_IDS := $(filter-out $(BENCH_TEST_IDS),$(TEST_ORDER))
BENCH_KEYS := $(call uniq,$(foreach i,$(BENCH_TEST_IDS),$(call t_bench_key,$(i))))
bench_tests = $(foreach i,$(BENCH_TEST_IDS),$(if $(filter $(1),$(call t_bench_key,$(i))),$(i)))
.PHONY: test-units $(addprefix test-bench.,$(BENCH_KEYS))
$(addprefix test-bench.,$(BENCH_KEYS)): test-bench.%:
	+@$(MAKE) --no-print-directory $(addprefix test.,$(call bench_tests,$*))
test-units:
	+@$(if $(UNIT_TEST_IDS),$(MAKE) --no-print-directory $(addprefix test.,$(UNIT_TEST_IDS)),:)

test: $(addprefix test-bench.,$(BENCH_KEYS)) test-units
	@mkdir -p $(BUILD); \
	: > $(BUILD)/results.txt; \
	for d in $(foreach i,$(TEST_IDS),$(call t_dir,$(i))); do \
	  if [ -f $$d/result ]; then cat $$d/result; else echo "FAIL $${d##*/} (no result)"; fi \
	    >> $(BUILD)/results.txt; \
	done; \
	passed=$$(grep -c '^PASS' $(BUILD)/results.txt || true); \
	failed=$$(grep -c '^FAIL' $(BUILD)/results.txt || true); \
	known=$$(grep -c '^KNOWN' $(BUILD)/results.txt || true); \
	echo "==== unit tests (build/results.txt)"; \
	cat $(BUILD)/results.txt; \
	if [ -z "$(TEST_IDS)" ]; then echo "no test selected (TESTS=\"$(TESTS)\")"; fi; \
	echo "$$known failing tests of known issues (README, Known issues; not counted below)"; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test-summary.txt; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]

# ---------------------------------------------------------------------------------------------
# coverage: line, branch and cover-point report of the tests of the last make test (those of
# build/results.txt, or those that TESTS selects when it is given), from the coverage.dat that
# each test's run wrote (no build or run of its own). lint/coverage.py merges them with
# verilator_coverage into build/coverage/merged.dat and reports, in build/coverage/report.txt,
# the line and branch figures over rtl/ per unit folder and in total against COVERAGE_GOAL, the
# exclusions of lint/coverage_exclusions.txt with their reasons, and the covergroup and
# cover-property bins hit; build/coverage/uncovered.txt lists the points not hit and
# build/coverage/annotated/ the annotated sources. It fails on a missed goal (the total line or
# branch figure below COVERAGE_GOAL, a cover-point bin neither hit nor excluded, an excluded
# point or bin that a test hits) and when the report cannot be made (no test, a test without
# its coverage.dat, data it cannot parse, a tool error, a stale exclusion). On one command line
# with test it runs after the tests (a failing test then stops it under -k; CI runs it as a step
# of its own).
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_GOAL ?= 90
COVERAGE_EXCLUSIONS := lint/coverage_exclusions.txt
cov_selected = $(filter command line,$(origin TESTS))
coverage: $(filter test all,$(MAKECMDGOALS))
	@echo "coverage: tests of $(if $(cov_selected),TESTS,$(BUILD)/results.txt)"
	@python3 lint/coverage.py --out $(BUILD)/coverage --exclusions $(COVERAGE_EXCLUSIONS) \
	  --goal $(COVERAGE_GOAL) --verilator-coverage $(VERILATOR_COVERAGE) \
	  --unit-dir $(BUILD)/unit $(if $(cov_selected),--tests \
	  $(foreach i,$(TEST_IDS),$(call t_name,$(i))),--results $(BUILD)/results.txt)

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

# The largest tops and the triplication synthesis first (make -j starts them in this order).
elab: elab-tmr $(addprefix elab.,$(TOPS_BY_SIZE))

# Triplication survives synthesis: Yosys synthesizes and flattens each top of the TMR-only units
# (TMR_ONLY, both configurations) and lint/tmr_check.py finds three flops for every bit of every
# idscp_tmr_reg and no other flop but the synchronizer stages of the crossing cells, which it
# lists by instance. One job per top and configuration: elab-tmr.<top>.<main|bringup_min>.
TMR_TOPS := $(sort $(foreach p,$(TMR_ONLY),$(or $(tmr_top.$(p)),$(error TMR_ONLY: no tmr_top.$(p)))))
TMR_CFGS := main bringup_min
TMR_JOBS := $(foreach t,$(TMR_TOPS),$(addprefix elab-tmr.$(t).,$(TMR_CFGS)))
elab-tmr: $(addprefix elab-tmr.,$(TMR_TOPS))
$(addprefix elab-tmr.,$(TMR_TOPS)): elab-tmr.%: $(addprefix elab-tmr.%.,$(TMR_CFGS))
.PHONY: $(TMR_JOBS) $(addprefix elab-tmr.,$(TMR_TOPS))

$(TMR_JOBS): elab-tmr.%:
	@mkdir -p $(BUILD)/elab
	@top=$(basename $*); cfg=$(subst .,,$(suffix $*)); \
	log=$(BUILD)/elab/tmr.$*; \
	def=$$([ $$cfg = main ] || echo "-D $(BRINGUP_DEFINE)"); \
	echo "elab: triplication of $$top ($$cfg)"; \
	TMPDIR=/tmp $(YOSYS) -q -l $$log.log -p "read_slang -D SYNTHESIS $$def \
	  $(call top_fargs,$(basename $*)) --top $$top; hierarchy -top $$top; \
	  synth -flatten -top $$top; write_json $$log.json" > /dev/null 2>&1 || { \
	  echo "elab: synthesis of $$top ($$cfg) failed, see $$log.log"; exit 1; }; \
	python3 lint/tmr_check.py $$log.json $$top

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
