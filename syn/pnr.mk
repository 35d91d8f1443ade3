# make pnr [PNR_TOPS="<top> ..."] [PNR_CORES=<n>]: the stock OpenROAD flow on ASAP7 (synthesis,
# floorplan, placement, clock tree, routing, extraction) of the bring-up configuration, then
# syn/pnr_check.tcl on each routed design: every net routed, no router DRC violation, no negative
# setup or hold slack at the slow (WC) and fast (BC) corners, clk_core 2500 ps and clk_aon
# 10000 ps, input and output delays on every port (syn/idscp.sdc). Outside the per-landing CI.
# bringup-min is over 40,000 cells after synthesis, so it is laid out unit by unit from the same
# config and constraints: control core, compute core, TCM subsystem, periphery (register fabric,
# run controller, context queue, EMU, interrupt controller, watchdog), AXI manager and
# subordinate. Reports: build/pnr/<top>/report.txt; the target fails on any miss or missing
# report.
PNR_TOPS ?= idscp_cc_core idscp_cmp_core idscp_tcm_top idscp_periph idscp_axim_top \
  idscp_axis_top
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
