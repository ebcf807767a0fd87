# ============================================================================
# sta.tcl : post-synthesis setup timing of one unit
# ============================================================================
# Run through the flow's run target, which sets the corner's LIB_FILES and the
# unit's result folders.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
set ram_lib $::env(OBJECTS_DIR)/ram_boxes.lib
if { [file exists $ram_lib] } {
  read_liberty $ram_lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set report $::env(REPORTS_DIR)/synth_timing_$::env(CORNER)
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} \
  -digits 1 > $report.paths
report_checks -path_delay max -to [all_outputs] -group_path_count 10000 -format end \
  -digits 1 > $report.outputs

# Port slack, read by the check on connections between units. A port with
# no timed path reads as the negative port delay, so negative figures are
# checked against an explicit path search and written as none.
set fh [open $report.ports w]
foreach {direction ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
  foreach port $ports {
    set slack [get_property $port slack_max]
    if { $slack ne "INF" && $slack < 0 } {
      if { $direction eq "in" } {
        set path [find_timing_paths -path_delay max -from $port -group_path_count 1]
      } else {
        set path [find_timing_paths -path_delay max -to $port -group_path_count 1]
      }
      if { [llength $path] == 0 } {
        set slack INF
      }
    }
    if { $slack eq "INF" } {
      puts $fh [format "%-3s %-40s %8s" $direction [get_full_name $port] none]
    } else {
      puts $fh [format "%-3s %-40s %8.1f" $direction [get_full_name $port] $slack]
    }
  }
}
close $fh

set cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set rams [get_cells -hierarchical -quiet -filter "ref_name =~ ut_ram_*" *]
set flops 0
foreach cell [all_registers -cells] {
  if { ![string match "ut_ram_*" [get_property $cell ref_name]] } {
    incr flops
  }
}
set cell_area [dict create]
foreach lib_cell [get_lib_cells */*] {
  dict set cell_area [get_name $lib_cell] [get_property $lib_cell area]
}
set area 0.0
foreach cell $cells {
  set ref [get_property $cell ref_name]
  if { [dict exists $cell_area $ref] } {
    set area [expr {$area + [dict get $cell_area $ref]}]
  }
}

set wns [worst_slack -max]
set tns [total_negative_slack -max]

set internal [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1]
set internal_slack [expr {[llength $internal] ? [get_property [lindex $internal 0] slack] : 0}]

set start "-"
set end "-"
set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if { [llength $paths] > 0 } {
  set worst [lindex $paths 0]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
}

# ----------------------------------------------------------------------------
# Summary line
# ----------------------------------------------------------------------------
set line [format "%-10s %7d %6d %4d %10.1f %8.1f %10.1f %8.1f  %s -> %s" $::env(DESIGN_NAME) \
  [expr {[llength $cells] - [llength $rams]}] $flops [llength $rams] $area \
  $wns $tns $internal_slack $start $end]
set fh [open $report.txt w]
puts $fh $line
close $fh
puts $line
