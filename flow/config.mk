# OpenROAD flow settings of elver-seq on IHP SG13G2 (stock flow, slang
# front end). Paths are relative to the repository this file sits in.
ELVER_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = elver_top
export DESIGN_NICKNAME = elver
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(ELVER_HOME)/,$(filter %.sv,$(file < $(ELVER_HOME)/rtl/elver.f)))
export SDC_FILE = $(ELVER_HOME)/flow/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, ABC remaps the adders into slow ripple chains.
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# About 450,000 um2 of cells (about 25,000, over 4,000 of them the flops of
# the two memory arrays) at about 55% utilization; the power ring needs
# 20 um between core and die edge.
export DIE_AREA = 0 0 940 940
export CORE_AREA = 20 20 920 920
