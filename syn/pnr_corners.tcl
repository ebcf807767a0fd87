# ============================================================================
# pnr_corners.tcl : per-corner slack, power and area after routing
# ============================================================================
# Run by the flow as POST_FINAL_REPORT_TCL, with parasitics of the routed
# design already loaded.

set fh [open $::env(REPORTS_DIR)/6_corners.rpt w]

# ----------------------------------------------------------------------------
# Timing and power per corner
# ----------------------------------------------------------------------------
foreach corner_name $::env(CORNERS) {
  set corner [sta::find_scene $corner_name]
  set setup_ws  [worst_slack -corner $corner_name -max]
  set setup_tns [total_negative_slack -corner $corner_name -max]
  set hold_ws   [worst_slack -corner $corner_name -min]
  set hold_tns  [total_negative_slack -corner $corner_name -min]
  set power     [lindex [sta::design_power $corner] 3]
  puts $fh [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f power_mw %.3f" \
    $corner_name $setup_ws $setup_tns $hold_ws $hold_tns [expr {$power * 1e3}]]
}

# ----------------------------------------------------------------------------
# Area and utilisation
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if { [$master isBlock] } {
    set macro_area [expr {$macro_area + $area}]
  } elseif { [$master isCore] && ![string match "*FILL*" [$master getName]] \
             && ![string match "DECAP*" [$master getName]] } {
    set std_area [expr {$std_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set utilisation [expr {100.0 * ($std_area + $macro_area) / $core_area}]
puts $fh [format "area std_um2 %.1f macro_um2 %.1f core_um2 %.1f util_pct %.1f" \
  $std_area $macro_area $core_area $utilisation]
close $fh
