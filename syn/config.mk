# OpenROAD flow settings of Idaho-SCP on ASAP7 (used by make synth and make pnr).
IDSCP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
# IDSCP_TOP selects the top: idscp_top (server-main), idscp_top_bringup_min, or a unit top of
# lint/tops.txt or of the list below. IDSCP_CFG selects the configuration of a unit top:
# server_main (its default parameter) or bringup_min (the parameter Cfg set to CfgBringupMin).
IDSCP_TOP ?= idscp_top_bringup_min
IDSCP_CFG ?= server_main
# The layout parts (syn/pnr.mk) take their file lists from lint/tops.txt, except the periphery.
# Unit tops that lint/tops.txt does not list (they are checked as part of idscp_top): the whole
# compute core (synthesis only: over the size of one layout) and the periphery.
IDSCP_CMP_CORE_LISTS := rtl/pkg.f rtl/common.f rtl/cmp_frontend.f rtl/recovery.f \
  rtl/cmp_pipeline.f rtl/icache.f rtl/dcache.f rtl/top.f
IDSCP_PERIPH_LISTS := rtl/pkg.f rtl/common.f rtl/regbus.f rtl/runctl.f rtl/emu.f rtl/ctq.f \
  rtl/intc.f rtl/wdt.f rtl/top.f
IDSCP_LISTS := $(strip $(if $(filter idscp_cmp_core,$(IDSCP_TOP)),$(IDSCP_CMP_CORE_LISTS),\
  $(if $(filter idscp_periph,$(IDSCP_TOP)),$(IDSCP_PERIPH_LISTS),\
  $(shell awk -v t=$(IDSCP_TOP) '$$1 == t { for (i = 2; i <= NF; i++) print $$i }' \
  $(IDSCP_ROOT)/lint/tops.txt))))
ifeq ($(IDSCP_LISTS),)
  $(error syn/config.mk: top $(IDSCP_TOP) is not listed in lint/tops.txt)
endif
ifneq ($(filter-out server_main bringup_min,$(IDSCP_CFG)),)
  $(error syn/config.mk: IDSCP_CFG must be server_main or bringup_min)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(IDSCP_TOP)
export DESIGN_NICKNAME = $(IDSCP_TOP)
export VERILOG_FILES = $(foreach l,$(IDSCP_LISTS),$(addprefix $(IDSCP_ROOT)/,\
  $(shell grep -v '^+' $(IDSCP_ROOT)/$(l))))
export VERILOG_INCLUDE_DIRS = $(IDSCP_ROOT)/rtl/common
export VERILOG_DEFINES = -D IDSCP_ASAP7_MACROS
# Tops not given Cfg: the complex (its own configuration), the reset synchronizer (no parameter),
# and the TCM port merge, which takes the complex's three requesters of the external TCM port
# (AXI subordinate write and read, debug system bus) in both configurations.
IDSCP_NO_CFG_TOPS := idscp_top idscp_top_bringup_min idscp_reset_sync idscp_tcm_port_mux
ifeq ($(IDSCP_TOP),idscp_tcm_port_mux)
  export VERILOG_TOP_PARAMS = NumPorts 3
else ifeq ($(IDSCP_CFG),bringup_min)
  ifeq ($(filter $(IDSCP_NO_CFG_TOPS),$(IDSCP_TOP)),)
    export VERILOG_TOP_PARAMS = Cfg idscp_cfg_pkg::CfgBringupMin
  endif
endif
# The bring-up complex keeps each layout part of syn/pnr.mk a module: make budgets takes the
# connections between the parts from its netlist (and the parts' insides from their own
# netlists: the flow's size threshold, SYNTH_MINIMUM_KEEP_SIZE, keeps no module inside a module
# kept by name). The threshold alone flattens the smaller parts into the level above. Part and
# instance, as the synthesis names the modules.
IDSCP_PART_INSTS := idscp_cc_core:u_top.u_cc idscp_cmp_fetch:u_top.u_cmp.u_fetch \
  idscp_cp_top:u_top.u_cmp.u_cp idscp_dc_top:u_top.u_cmp.u_dc idscp_tcm_top:u_top.u_tcm \
  idscp_tcm_port_mux:u_top.u_ext_tcm_mux idscp_rb_fabric:u_top.u_periph.u_rb \
  idscp_rc_top:u_top.u_periph.u_rc idscp_ctq_top:u_top.u_periph.u_ctq \
  idscp_wdt_top:u_top.u_periph.u_wdt idscp_emu_top:u_top.u_periph.u_emu \
  idscp_intc_top:u_top.u_periph.u_intc idscp_rb_status:u_top.u_periph.u_status \
  idscp_axim_top:u_top.u_axim idscp_axis_top:u_top.u_axis idscp_dm_top:u_top.u_dm \
  idscp_reset_sync:u_top.u_rst_core_sync idscp_reset_sync:u_top.u_rst_aon_sync
ifeq ($(IDSCP_TOP),idscp_top_bringup_min)
  idscp_part_module = $(word 1,$(subst :, ,$(1)))$$$(IDSCP_TOP).$(word 2,$(subst :, ,$(1)))
  export SYNTH_KEEP_MODULES = $(foreach p,$(IDSCP_PART_INSTS),$(call idscp_part_module,$(p)))
endif
# One constraint file for every top (clock ports clk_core_i or clk_i, clk_aon_i where present).
# It takes the configuration and, in the bring-up configuration, the layout parts' port budgets
# (syn/idscp_budgets.sdc, make budgets) from the environment.
export SDC_FILE = $(IDSCP_ROOT)/syn/idscp.sdc
export IDSCP_CFG
export IDSCP_BUDGETS = $(IDSCP_ROOT)/syn/idscp_budgets.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1
# Delay target of the ABC mapping: the clk_core period of both constraint files.
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Slow (WC) and fast (BC) corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros the RAM wrappers may instantiate.
IDSCP_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_256x256 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x64 fakeram_256x128 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(IDSCP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(IDSCP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
# The platform has no GDS of its RAM and register-file macros (abstracts only); the final merge
# leaves both kinds as empty cells (a Python regular expression of cell names).
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Each part is timed as it is clocked in the assembled complex (syn/cts_latency.tcl): the timing
# repair of the clock-tree and global-routing steps.
export PRE_CTS_TCL = $(IDSCP_ROOT)/syn/cts_latency.tcl
export PRE_GLOBAL_ROUTE_TCL = $(IDSCP_ROOT)/syn/cts_latency.tcl
# The reset synchronizer part is six cells: a core sized by utilization is a few sites wide, too
# narrow for detailed placement, so its die is fixed (microns).
ifeq ($(IDSCP_TOP),idscp_reset_sync)
  export DIE_AREA = 0 0 12 12
  export CORE_AREA = 1.08 1.08 10.8 10.8
else ifeq ($(IDSCP_TOP),idscp_tcm_port_mux)
  # 701 cells and 636 ports: the die is sized by the pins' perimeter, not by utilization.
  export DIE_AREA = 0 0 30 30
  export CORE_AREA = 1.08 1.08 28.92 28.92
else ifeq ($(IDSCP_TOP),idscp_dm_top)
  # 2,697 port bits: a core sized by 40 % utilization has 2,236 pin positions on its perimeter,
  # so the die is sized by the pins.
  export DIE_AREA = 0 0 70 70
  export CORE_AREA = 1.08 1.08 68.92 68.92
else
  export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55
