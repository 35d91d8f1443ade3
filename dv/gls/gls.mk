# make gls: gate-level checks of the synthesized bring-up netlist in Icarus Verilog (outside CI).
# The netlist is the OpenROAD-flow synthesis of idscp_top_bringup_min (make synth
# SYNTH_TOP=idscp_top_bringup_min) of the current sources: dv/gls/netlist.sh records, beside the
# netlist (GLS_RECORD), the revision whose files the synthesis read (git describe --always, with
# -dirty when an input differs from it) and the SHA-256 of the netlist and of every input
# (lint/tops.txt, the top's RTL lists and their files, the include files of rtl/common,
# syn/config.mk, syn/idscp.sdc). The target synthesizes the netlist
# when it is missing or when GLS_SYNTH=1 (the flow's synthesis results of the top are deleted
# first), and refuses a netlist without its record, replaced after its synthesis, or whose
# inputs differ from the current files (it lists them). GLS_NETLIST names another copy, with its
# record; only the flow's own output is synthesized. The bench dv/gls/tb_gls.sv runs it with the
# flow's ASAP7 cell models (GLS_CELLS: the RVT files and empty.v of
# $(FLOW_HOME)/platforms/asap7/verilog/stdcell, read in place) and the bench's models of the SRAM
# macros (dv/gls/fake*.sv), every flop and RAM starting unknown: the X check of the control
# outputs and the CRC32 run on both compute harts with the control core (programs cc_boot_tcm_2
# and crc_tcm_2). Logs in build/gls/; the target fails on a missing netlist, cell model or
# program, a refused netlist, on a compile message other than the cell models' unsupported
# specify paths (path delays: the run has no delays), on a time-out (GLS_TIMEOUT seconds) and
# unless the last line of the run is GLS PASSED. It prints the netlist's revision, the simulated
# cycles and the wall-clock times; build/gls/result names the revision.
IVERILOG ?= iverilog
VVP ?= vvp
GLS_TOP := idscp_top_bringup_min
GLS_SYNTH_NETLIST := build/syn/results/asap7/$(GLS_TOP)/base/1_2_yosys.v
GLS_NETLIST ?= $(GLS_SYNTH_NETLIST)
GLS_RECORD = $(GLS_NETLIST).sources
GLS_SYNTH ?= 0
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_BENCH := dv/gls/tb_gls.sv dv/gls/fakeram7_64x25.sv dv/gls/fakeram_256x64.sv \
  dv/gls/fakeregfile_32x46.sv
GLS_OUT := build/gls
GLS_CC_PROG := cc_boot_tcm_2
GLS_CMP_PROG := crc_tcm_2
GLS_TIMEOUT ?= 3000
GLS_MAX_CYCLES ?= 8000
# Icarus does not model state-dependent edge path delays (ifnone) of the flop cells; they are
# timing only, and the run has no delays.
GLS_KNOWN_MSG := sorry: ifnone with an edge-sensitive path is not supported

.PHONY: gls
gls:
	@test -d "$(GLS_CELL_DIR)" || { echo "gls: no cell models in '$(GLS_CELL_DIR)'" \
	  "(set FLOW_HOME to the flow's folder)"; exit 1; }
	@for f in $(GLS_CELLS); do test -s $$f || { echo "gls: cell model $$f missing"; exit 1; }; \
	done; \
	n=$$(echo $(GLS_CELLS) | wc -w); [ $$n -ge 2 ] || { echo "gls: no RVT cell models"; exit 1; }
	@if [ "$(GLS_SYNTH)" = 1 ] || [ ! -e $(GLS_NETLIST) ]; then \
	  if [ "$(GLS_NETLIST)" != "$(GLS_SYNTH_NETLIST)" ]; then \
	    echo "gls: $(GLS_NETLIST) is not the synthesis output $(GLS_SYNTH_NETLIST)" \
	      "$(if $(filter 1,$(GLS_SYNTH)),(GLS_SYNTH=1),(missing))"; exit 1; fi; \
	  echo "gls: synthesizing $(GLS_TOP)"; \
	  rm -f $(GLS_RECORD) $(dir $(GLS_SYNTH_NETLIST))1_*; \
	  mkdir -p $(GLS_OUT); \
	  dv/gls/netlist.sh inputs $(GLS_TOP) > $(GLS_OUT)/synth_inputs.txt; \
	  t0=$$(date +%s); \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$(GLS_TOP); \
	  echo "gls: synthesis $$(($$(date +%s) - t0)) s wall clock"; \
	  dv/gls/netlist.sh record $(GLS_TOP) $(GLS_NETLIST) $(GLS_RECORD) \
	    $(GLS_OUT)/synth_inputs.txt; \
	fi; \
	dv/gls/netlist.sh check $(GLS_TOP) $(GLS_NETLIST) $(GLS_RECORD) > /dev/null
	@$(MAKE) --no-print-directory sw.$(GLS_CC_PROG) sw.$(GLS_CMP_PROG) > /dev/null
	@mkdir -p $(GLS_OUT)
	@rm -f $(GLS_OUT)/tb_gls.vvp $(GLS_OUT)/result; \
	rev=$$(dv/gls/netlist.sh check $(GLS_TOP) $(GLS_NETLIST) $(GLS_RECORD)); \
	echo "gls: netlist $(GLS_NETLIST), synthesized at $$rev from the current sources" \
	  "(tree at $$(git describe --always --dirty))"; \
	echo "gls: compile (log $(GLS_OUT)/compile.log)"; \
	t0=$$(date +%s); \
	rc=0; nice timeout $(GLS_TIMEOUT) $(IVERILOG) -g2012 -o $(GLS_OUT)/tb_gls.vvp -s tb_gls \
	  $(GLS_BENCH) $(GLS_CELLS) $(GLS_NETLIST) > $(GLS_OUT)/compile.log 2>&1 || rc=$$?; \
	other=$$(grep -v -F '$(GLS_KNOWN_MSG)' $(GLS_OUT)/compile.log || true); \
	if [ $$rc -ne 0 ] || [ -n "$$other" ] || [ ! -s $(GLS_OUT)/tb_gls.vvp ]; then \
	  tail -n 40 $(GLS_OUT)/compile.log; echo "gls: compile failed (status $$rc)"; exit 1; fi; \
	t1=$$(date +%s); \
	echo "gls: compiled in $$((t1 - t0)) s; run (log $(GLS_OUT)/run.log)"; \
	rc=0; nice timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_OUT)/tb_gls.vvp \
	  +cc_hex=build/sw/$(GLS_CC_PROG).hex +cmp_hex=build/sw/$(GLS_CMP_PROG).hex \
	  +max_cycles=$(GLS_MAX_CYCLES) > $(GLS_OUT)/run.log 2>&1 || rc=$$?; \
	t2=$$(date +%s); \
	grep -E '^(ERROR|check|x-check|cycles|reset|TCM|images|boot|control-core|retired|trap)' \
	  $(GLS_OUT)/run.log | head -n 60 || true; \
	last=$$(tail -n 1 $(GLS_OUT)/run.log); \
	echo "gls: run $$((t2 - t1)) s wall clock, status $$rc"; \
	if [ $$rc -eq 124 ]; then echo "gls: FAIL (time-out after $(GLS_TIMEOUT) s)"; exit 1; fi; \
	if [ $$rc -ne 0 ] || [ "$$last" != "GLS PASSED" ]; then \
	  echo "gls: FAIL (last line: $$last)"; exit 1; fi; \
	echo "PASS gls (netlist of $(GLS_TOP) synthesized at $$rev)" > $(GLS_OUT)/result; \
	echo "gls: PASS (netlist synthesized at $$rev)"
