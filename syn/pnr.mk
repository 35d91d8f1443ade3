# make pnr [PNR_TOPS="<top> ..."] [PNR_CORES=<n>]: the stock OpenROAD flow on ASAP7 (synthesis,
# floorplan, placement, clock tree, routing, extraction) of the bring-up configuration, then
# syn/pnr_check.tcl on each routed design: every net routed, no router DRC violation, no negative
# setup or hold slack at the slow (WC) and fast (BC) corners, clk_core 2500 ps and clk_aon
# 10000 ps, input and output delays on every port (syn/idscp.sdc). Outside the per-landing CI.
# bringup-min is over 40,000 cells after synthesis, so it is laid out part by part from the same
# config and constraints; the parts hold every module of idscp_top: control core, TCM subsystem
# and the TCM port merge of its external port, periphery (register fabric, run controller,
# context queue, EMU, interrupt controller, watchdog), AXI manager and subordinate, debug module,
# the top level's reset synchronizer (one part for both instances), and the compute core (over
# 100,000 cells) as its three units: the fetch unit (front end and I-cache), the pipeline with its
# register files, and the load-store unit with the D-cache. Only the top level's gates between
# the parts (the boot-hold OR of the control core's fetch enable, the per-hart OR of the
# reservation clears) are in no part.
# Reports: build/pnr/<top>/report.txt; the target fails on any miss or missing report.
PNR_PARTS := idscp_cc_core idscp_cmp_fetch idscp_cp_top idscp_dc_top idscp_tcm_top \
  idscp_tcm_port_mux idscp_periph idscp_axim_top idscp_axis_top idscp_dm_top idscp_reset_sync
PNR_TOPS ?= $(PNR_PARTS)
PNR_CORES ?= 4
PNR_WORK := $(CURDIR)/build/pnr
PNR_ORFS = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES -u MAKELEVEL TMPDIR=/tmp \
  TERM=$(if $(filter-out dumb,$(TERM)),$(TERM),xterm) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk IDSCP_CFG=bringup_min \
  WORK_HOME=$(PNR_WORK) FLOW_VARIANT=bringup_min NUM_CORES=$(PNR_CORES)

.PHONY: pnr
pnr: $(addprefix pnr.,$(PNR_TOPS))
	@fail=0; for t in $(PNR_TOPS); do \
	  r=$(PNR_WORK)/$$t/report.txt; \
	  if [ -f $$r ] && grep -q '^status: pass' $$r; then echo "pnr: $$t pass"; \
	  else echo "pnr: $$t FAIL"; fail=1; fi; \
	done; exit $$fail

pnr.%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: set FLOW_HOME to the flow's folder"; exit 1; }
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_WORK)/$*/report.txt
	@echo "pnr: $* (log $(PNR_WORK)/$*/flow.log)"
	@$(PNR_ORFS) IDSCP_TOP=$* finish > $(PNR_WORK)/$*/flow.log 2>&1 || { \
	  tail -n 40 $(PNR_WORK)/$*/flow.log; echo "pnr: flow of $* failed"; exit 1; }
	@IDSCP_REPORT=$(PNR_WORK)/$*/report.txt $(PNR_ORFS) IDSCP_TOP=$* run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=idscp_pnr_check \
	  > $(PNR_WORK)/$*/check.log 2>&1 || { \
	  tail -n 20 $(PNR_WORK)/$*/check.log; echo "pnr: $* misses a sign-off check"; exit 1; }
	@test -s $(PNR_WORK)/$*/report.txt || { echo "pnr: $(PNR_WORK)/$*/report.txt missing"; exit 1; }
	@cat $(PNR_WORK)/$*/report.txt

# make pnr-synth.<top>: the synthesis step of make pnr alone (same flow folder, so a later
# pnr.<top> goes on from its netlist), then syn/sta.tcl on the netlist: cells and timing before
# placement of the bring-up configuration in build/pnr/<top>/synth_report.txt.
pnr-synth.%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: set FLOW_HOME to the flow's folder"; exit 1; }
	@mkdir -p $(PNR_WORK)/$*
	@rm -f $(PNR_WORK)/$*/synth_report.txt
	@echo "pnr-synth: $* (log $(PNR_WORK)/$*/synth.log)"
	@$(PNR_ORFS) IDSCP_TOP=$* synth > $(PNR_WORK)/$*/synth.log 2>&1 || { \
	  tail -n 40 $(PNR_WORK)/$*/synth.log; echo "pnr-synth: synthesis of $* failed"; exit 1; }
	@IDSCP_REPORT=$(PNR_WORK)/$*/synth_report.txt $(PNR_ORFS) IDSCP_TOP=$* run \
	  RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=idscp_sta > $(PNR_WORK)/$*/sta.log 2>&1 || { \
	  tail -n 40 $(PNR_WORK)/$*/sta.log; echo "pnr-synth: timing of $* failed"; exit 1; }
	@grep -q '^status: timed' $(PNR_WORK)/$*/synth_report.txt || { \
	  echo "pnr-synth: $(PNR_WORK)/$*/synth_report.txt missing or not timed"; exit 1; }
	@sed -n '/^==== summary/,/^$$/p' $(PNR_WORK)/$*/synth_report.txt
