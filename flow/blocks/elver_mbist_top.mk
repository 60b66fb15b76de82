# Companion block alone: elver_mbist_top, no memory macros.
ELVER_BLOCK := elver_mbist_top
ELVER_BLOCK_FILELIST := rtl/mbist/mbist.f
export DESIGN_NICKNAME = elver_mbist
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/logic.mk
