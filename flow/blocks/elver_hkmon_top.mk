# Companion block alone: elver_hkmon_top, no memory macros.
ELVER_BLOCK := elver_hkmon_top
ELVER_BLOCK_FILELIST := rtl/hkmon/hkmon.f
export DESIGN_NICKNAME = elver_hkmon
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/logic.mk
