# SRAM macros in a row under the top edge of the core, found by master so that
# instance names from synthesis don't matter

set core [ord::get_core_area]
set core_top [lindex $core 3]
set gap 60
set x [expr {[lindex $core 0] + $gap}]

foreach master {
  RM_IHPSG13_1P_2048x64_c2_bm_bist
  RM_IHPSG13_2P_1024x32_c2_bm_bist
  RM_IHPSG13_1P_256x32_c2_bm_bist
} {
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] getName] ne $master} {
      continue
    }
    set width [ord::dbu_to_microns [[$inst getMaster] getWidth]]
    set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
    set y [expr {$core_top - $height - 10}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    $inst setPlacementStatus FIRM
    set x [expr {$x + $width + $gap}]
  }
}
