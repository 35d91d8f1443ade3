# make synth [SYNTH_TOP=<top>] [SYNTH_CORES=<n>]: OpenROAD-flow-scripts synthesis on ASAP7 of one
# top of lint/tops.txt (default idscp_top, server-main configuration), then timing of the
# synthesized netlist in OpenROAD (syn/sta.tcl) at the clocks of its constraints
# (syn/idscp.sdc, one file for every top). Flow outputs go to build/syn/ (flow
# folders results/, logs/, reports/, objects/); the timing report is build/syn/<top>/report.txt.
# The target fails when synthesis fails, when a register endpoint is not constrained by a clock or
# when the report is missing; negative slack is reported, not failed. Timing before placement: no
# wire parasitics, ideal clocks, no recovery/removal checks. FLOW_HOME names the flow's folder.
# build/syn/<top>/revision.txt records the revision of the sources (make budgets names it).
SYNTH_TOP ?= idscp_top
SYNTH_CORES ?= 4
SYNTH_WORK := $(CURDIR)/build/syn
SYNTH_REPORT := $(SYNTH_WORK)/$(SYNTH_TOP)/report.txt
# The flow runs in a clean make environment (no flags of this build), with a short TMPDIR and a
# terminal type set, without which Yosys's abc can hang.
SYNTH_ORFS = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES -u MAKELEVEL TMPDIR=/tmp \
  TERM=$(if $(filter-out dumb,$(TERM)),$(TERM),xterm) \
  IDSCP_REPORT=$(SYNTH_REPORT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk IDSCP_TOP=$(SYNTH_TOP) WORK_HOME=$(SYNTH_WORK) \
  FLOW_VARIANT=base NUM_CORES=$(SYNTH_CORES)

.PHONY: synth
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: set FLOW_HOME to the flow's folder"; exit 1; }
	@mkdir -p $(SYNTH_WORK)/$(SYNTH_TOP)
	@rm -f $(SYNTH_REPORT)
	@r=$$(git rev-parse --short=12 HEAD 2>/dev/null || echo unknown); \
	  test -z "$$(git status --porcelain -- rtl 2>/dev/null)" || \
	  r="$$r with uncommitted changes in rtl/"; echo "$$r" > $(SYNTH_WORK)/$(SYNTH_TOP)/revision.txt
	@echo "synth: $(SYNTH_TOP) (log $(SYNTH_WORK)/$(SYNTH_TOP)/flow.log)"
	@$(SYNTH_ORFS) synth > $(SYNTH_WORK)/$(SYNTH_TOP)/flow.log 2>&1 || { \
	  tail -n 40 $(SYNTH_WORK)/$(SYNTH_TOP)/flow.log; echo "synth: $(SYNTH_TOP) failed"; exit 1; }
	@$(SYNTH_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=idscp_sta \
	  > $(SYNTH_WORK)/$(SYNTH_TOP)/sta.log 2>&1 || { \
	  tail -n 40 $(SYNTH_WORK)/$(SYNTH_TOP)/sta.log; echo "synth: timing of $(SYNTH_TOP) failed"; \
	  exit 1; }
	@test -s $(SYNTH_REPORT) || { echo "synth: $(SYNTH_REPORT) is missing"; exit 1; }
	@grep -q '^status: timed' $(SYNTH_REPORT) || { \
	  grep -E '^(status|unconstrained|registers)' $(SYNTH_REPORT); exit 1; }
	@sed -n '/^==== summary/,/^$$/p' $(SYNTH_REPORT)
