# The SRAM macros of the blocks that hold the sequencer core: the program
# memory in one 64x32 macro, the capture memory in two 64x22 (specification,
# section 15). Their views are read from the PDK installation in $PDK_ROOT.
ELVER_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ELVER_MACROS := RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_64x22_c2

# Selects the SRAM macros behind elver_ram_1r1w instead of its behavioral
# array.
export VERILOG_DEFINES = -DELVER_SRAM_MACROS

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
# The report times the no-bubble fetch path through the program macro.
export ELVER_FETCH_PATH = 1
