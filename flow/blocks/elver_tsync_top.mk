# Companion block alone: elver_tsync_top, no memory macros.
ELVER_BLOCK := elver_tsync_top
ELVER_BLOCK_FILELIST := rtl/tsync/tsync.f
export DESIGN_NICKNAME = elver_tsync
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/logic.mk
