# OpenROAD flow settings of elver-seq on IHP SG13G2 (stock flow, slang
# front end). Paths are relative to the repository this file sits in; the
# SRAM macro views are read from the PDK installation in $PDK_ROOT.
ELVER_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ELVER_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ELVER_MACROS := RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_64x22_c2

export DESIGN_NAME = elver_top
export DESIGN_NICKNAME = elver
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(ELVER_HOME)/,$(filter %.sv,$(file < $(ELVER_HOME)/rtl/elver.f)))
export SDC_FILE = $(ELVER_HOME)/flow/constraint.sdc
# Selects the SRAM macros behind elver_ram_1r1w instead of its behavioral
# array.
export VERILOG_DEFINES = -DELVER_SRAM_MACROS

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, ABC remaps the adders into slow ripple chains.
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# Program memory: one 64x32 macro; capture memory: two 64x22 macros.
export ADDITIONAL_LEFS = $(foreach m,$(ELVER_MACROS),$(ELVER_SRAM)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(ELVER_MACROS),$(ELVER_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(ELVER_MACROS),$(ELVER_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(ELVER_MACROS),$(ELVER_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_GDS = $(foreach m,$(ELVER_MACROS),$(ELVER_SRAM)/gds/$(m).gds)

export PDN_TCL = $(ELVER_HOME)/flow/pdn.tcl
export MACRO_PLACEMENT_TCL = $(ELVER_HOME)/flow/macros.tcl
# Keeps standard cells 10 um clear of the macros (their pins and rails).
export MACRO_PLACE_HALO = 10 10
export TAPCELL_TCL = $(ELVER_HOME)/flow/tapcell.tcl
# Hold is repaired before detailed routing with estimated parasitics; the
# extracted ones of the routed design cost up to 0.15 ns at the macros' data
# and address pins (hold times up to 1.38 ns at the slow corner), so the
# repair aims 0.3 ns above zero.
export HOLD_SLACK_MARGIN = 0.3

# About 84,000 um2 of standard cells (5,600 cells) and 131,389 um2 of macros:
# the capture macros side by side along the top of the core, the program
# macro below, logic between them. The power ring needs 20 um between core
# and die edge.
export DIE_AREA = 0 0 1160 400
export CORE_AREA = 20 20 1140 380
