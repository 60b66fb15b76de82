# The sequencer alone (release 1.0 figures).
ELVER_BLOCK := elver_top
ELVER_BLOCK_FILELIST := rtl/elver.f
export DESIGN_NICKNAME = elver
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/macros.mk
# About 84,000 um2 of standard cells (5,600 cells) and 131,389 um2 of macros:
# the capture macros side by side along the top of the core, the program
# macro below, logic between them. The power ring needs 20 um between core
# and die edge.
export DIE_AREA = 0 0 1160 400
export CORE_AREA = 20 20 1140 380
