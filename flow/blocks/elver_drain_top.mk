# Companion block alone: elver_drain_top, no memory macros.
ELVER_BLOCK := elver_drain_top
ELVER_BLOCK_FILELIST := rtl/drain/drain.f
export DESIGN_NICKNAME = elver_drain
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/logic.mk
