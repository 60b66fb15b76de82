# Settings every elver-seq block shares in the stock OpenROAD flow on IHP
# SG13G2 (slang front end); a block's file in flow/blocks/ includes it after
# setting ELVER_BLOCK_FILELIST. Paths are relative to the repository.
ELVER_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(ELVER_BLOCK)

# The sources are the .sv lines of the block's file list (a line "-f LIST"
# is read in its place, as the simulators do).
elver_filelist = $(foreach line,$(file < $(ELVER_HOME)/$(1)),$(if $(filter %.sv,$(line)),$(ELVER_HOME)/$(line)))
elver_sources = $(call elver_filelist,$(1)) \
  $(foreach sub,$(shell sed -n 's/^-f //p' $(ELVER_HOME)/$(1)),$(call elver_sources,$(sub)))
export VERILOG_FILES := $(call elver_sources,$(ELVER_BLOCK_FILELIST))
# The flow expands every variable it finds; the two functions above read a
# file, so they must not outlive this use.
undefine elver_sources
undefine elver_filelist
export SDC_FILE = $(ELVER_HOME)/flow/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, ABC remaps the adders into slow ripple chains.
export SYNTH_ARGS = -noabc
export CORNERS = slow fast
