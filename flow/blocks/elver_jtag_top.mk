# Companion block alone: elver_jtag_top, no memory macros.
ELVER_BLOCK := elver_jtag_top
ELVER_BLOCK_FILELIST := rtl/jtag/jtag.f
export DESIGN_NICKNAME = elver_jtag
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/logic.mk
