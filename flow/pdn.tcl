# Power grid of elver-seq: the platform's standard-cell grid plus a grid over
# each SRAM macro, whose VDD!, VDDARRAY! and VSS! rails (Metal4) are joined
# by horizontal Metal5 stripes that meet the platform's TopMetal1 stripes.
source $::env(PLATFORM_DIR)/pdn.tcl

# The array supply runs at the core voltage: both macro supplies go to VDD.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# A 74.87 um high macro gets four VDD/VSS pairs; a VDD stripe crosses both the
# lower VDD! rails (support logic) and the upper VDDARRAY! rails (array).
define_pdn_grid -name {sram_grid} -voltage_domains {CORE} -macro \
  -cells {RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_64x22_c2} -halo {2.0 2.0 2.0 2.0}
add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.200} -pitch {18.0} -offset {4.0} \
  -spacing {4.0}
add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
