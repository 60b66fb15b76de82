# The system top: the sequencer core with every companion block attached.
ELVER_BLOCK := elver_sys_top
ELVER_BLOCK_FILELIST := rtl/sys/sys.f
export DESIGN_NICKNAME = elver_sys
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
include $(ELVER_HOME)/flow/macros.mk
# The macros as in elver_top; the taller core leaves room for the companion
# blocks' logic between the capture and program memories: about 390,000 um2
# of standard cells after synthesis (28,300 cells) and 131,389 um2 of
# macros, 54% of a 1120 x 860 um core.
export DIE_AREA = 0 0 1160 900
export CORE_AREA = 20 20 1140 880
