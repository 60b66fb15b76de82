# SRAM macro placement of elver-seq, found by cell name so that the flattened
# instance names do not matter. Capture memory (two 64x22) along the top of
# the core with its pins facing down; program memory (64x32) at the bottom,
# mirrored so that its pins face up: the logic sits between them.
set elver_wide {}
set elver_narrow {}
foreach inst [[ord::get_db_block] getInsts] {
  switch -- [[$inst getMaster] getName] {
    RM_IHPSG13_2P_64x32_c2 { lappend elver_wide [$inst getName] }
    RM_IHPSG13_2P_64x22_c2 { lappend elver_narrow [$inst getName] }
  }
}
if { [llength $elver_wide] != 1 || [llength $elver_narrow] != 2 } {
  error "expected one RM_IHPSG13_2P_64x32_c2 and two RM_IHPSG13_2P_64x22_c2"
}
lassign [ord::get_core_area] core_lx core_ly core_ux core_uy
set gap 12.0
set narrow_y [expr {$core_uy - $gap - 74.87}]
set narrow_x $core_lx
foreach name [lsort $elver_narrow] {
  place_macro -macro_name $name -location [list [expr {$narrow_x + $gap}] $narrow_y] \
    -orientation R0
  set narrow_x [expr {$narrow_x + $gap + 526.03}]
}
set wide_x [expr {($core_lx + $core_ux - 702.83) / 2.0}]
place_macro -macro_name [lindex $elver_wide 0] -location [list $wide_x [expr {$core_ly + $gap}]] \
  -orientation MX
