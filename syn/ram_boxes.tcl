# ============================================================================
# ram_boxes.tcl : RAM wrapper black boxes and their Liberty
# ============================================================================
# Sourced by Yosys through SYNTH_CANONICALIZE_TCL, after elaboration and
# before the flow's memory check.

# ----------------------------------------------------------------------------
# Macro timing
# ----------------------------------------------------------------------------
# Taken from the platform's fakeram7 and fakeregfile Liberty, which give the
# same figures for every size (ps and fF).
set ::ram_clk_to_q    218
set ::ram_setup       50
set ::ram_hold        50
set ::ram_pin_cap     5
set ::ram_clk_cap     25
set ::ram_slew_min    9
set ::ram_slew_max    227
set ::ram_load_min    5
set ::ram_load_max    500

set ::ram_ports(ut_ram_1p)   {{clk in 1} {en_i in 1} {we_i in 1} {addr_i in A} {wdata_i in W} {rdata_o out W}}
set ::ram_ports(ut_ram_1r1w) {{clk in 1} {re_i in 1} {raddr_i in A} {rdata_o out W} {we_i in 1} {waddr_i in A} {wdata_i in W}}

# ----------------------------------------------------------------------------
# Shape names
# ----------------------------------------------------------------------------
proc ram_shape_name { kind depth width addr_w } {
  set name "${kind}_${depth}x${width}"
  if { (1 << $addr_w) < $depth || (1 << ($addr_w - 1)) >= $depth } {
    append name "_a${addr_w}"
  }
  return $name
}

proc ram_pin_width { spec width addr_w } {
  switch -- $spec {
    W { return $width }
    A { return $addr_w }
    default { return 1 }
  }
}

# ----------------------------------------------------------------------------
# Black box module
# ----------------------------------------------------------------------------
proc ram_write_box { fh name kind width addr_w } {
  global ram_ports
  set names {}
  foreach port $ram_ports($kind) {
    lappend names [lindex $port 0]
  }
  puts $fh "(* blackbox *)"
  puts $fh "module $name ([join $names {, }]);"
  foreach port $ram_ports($kind) {
    lassign $port pin dir spec
    set bits [ram_pin_width $spec $width $addr_w]
    set range ""
    if { $bits > 1 } {
      set range "\[[expr {$bits - 1}]:0\] "
    }
    set direction output
    if { $dir eq "in" } {
      set direction input
    }
    puts $fh "  $direction ${range}${pin};"
  }
  puts $fh "endmodule"
}

# ----------------------------------------------------------------------------
# Liberty cell
# ----------------------------------------------------------------------------
proc ram_check_arcs { fh indent } {
  global ram_setup ram_hold
  foreach {kind value} [list setup_rising $ram_setup hold_rising $ram_hold] {
    puts $fh "${indent}timing () \{"
    puts $fh "${indent}  related_pin : \"clk\";"
    puts $fh "${indent}  timing_type : $kind;"
    foreach edge {rise_constraint fall_constraint} {
      puts $fh "${indent}  $edge (ram_check) { values (\"$value, $value\", \"$value, $value\"); }"
    }
    puts $fh "${indent}\}"
  }
}

proc ram_write_cell { fh name kind width addr_w } {
  global ram_ports ram_clk_to_q ram_pin_cap ram_clk_cap ram_slew_min ram_slew_max
  foreach bits [lsort -unique [list $width $addr_w]] {
    puts $fh "  type (${name}_bus$bits) \{"
    puts $fh "    base_type : array;"
    puts $fh "    data_type : bit;"
    puts $fh "    bit_width : $bits;"
    puts $fh "    bit_from : [expr {$bits - 1}];"
    puts $fh "    bit_to : 0;"
    puts $fh "    downto : true;"
    puts $fh "  \}"
  }
  puts $fh "  cell ($name) \{"
  puts $fh "    area : 0;"
  puts $fh "    interface_timing : true;"
  puts $fh "    dont_use : true;"
  foreach port $ram_ports($kind) {
    lassign $port pin dir spec
    set bits [ram_pin_width $spec $width $addr_w]
    if { $pin eq "clk" } {
      puts $fh "    pin (clk) \{"
      puts $fh "      direction : input;"
      puts $fh "      clock : true;"
      puts $fh "      capacitance : $ram_clk_cap;"
      puts $fh "    \}"
      continue
    }
    if { $bits > 1 } {
      puts $fh "    bus ($pin) \{"
      puts $fh "      bus_type : ${name}_bus$bits;"
    } else {
      puts $fh "    pin ($pin) \{"
    }
    if { $dir eq "in" } {
      puts $fh "      direction : input;"
      puts $fh "      capacitance : $ram_pin_cap;"
      ram_check_arcs $fh "      "
    } else {
      puts $fh "      direction : output;"
      puts $fh "      timing () \{"
      puts $fh "        related_pin : \"clk\";"
      puts $fh "        timing_type : rising_edge;"
      puts $fh "        timing_sense : non_unate;"
      foreach edge {cell_rise cell_fall} {
        puts $fh "        $edge (ram_delay) { values (\"$ram_clk_to_q, $ram_clk_to_q\", \"$ram_clk_to_q, $ram_clk_to_q\"); }"
      }
      foreach edge {rise_transition fall_transition} {
        puts $fh "        $edge (ram_slew) { values (\"$ram_slew_min, $ram_slew_max\"); }"
      }
      puts $fh "      \}"
    }
    puts $fh "    \}"
  }
  puts $fh "  \}"
}

proc ram_write_header { fh } {
  global ram_slew_min ram_slew_max ram_load_min ram_load_max
  puts $fh "library (ut_ram_boxes) \{"
  puts $fh "  delay_model : table_lookup;"
  puts $fh "  time_unit : \"1ps\";"
  puts $fh "  voltage_unit : \"1V\";"
  puts $fh "  current_unit : \"1mA\";"
  puts $fh "  leakage_power_unit : \"1nW\";"
  puts $fh "  pulling_resistance_unit : \"1kohm\";"
  puts $fh "  capacitive_load_unit (1, ff);"
  puts $fh "  nom_process : 1;"
  puts $fh "  nom_temperature : 100;"
  puts $fh "  nom_voltage : 0.63;"
  foreach key {input_threshold_pct output_threshold_pct} {
    puts $fh "  ${key}_rise : 50;"
    puts $fh "  ${key}_fall : 50;"
  }
  foreach edge {rise fall} {
    puts $fh "  slew_lower_threshold_pct_$edge : 20;"
    puts $fh "  slew_upper_threshold_pct_$edge : 80;"
  }
  puts $fh "  lu_table_template (ram_delay) \{"
  puts $fh "    variable_1 : input_net_transition;"
  puts $fh "    variable_2 : total_output_net_capacitance;"
  puts $fh "    index_1 (\"$ram_slew_min, $ram_slew_max\");"
  puts $fh "    index_2 (\"$ram_load_min, $ram_load_max\");"
  puts $fh "  \}"
  puts $fh "  lu_table_template (ram_slew) \{"
  puts $fh "    variable_1 : total_output_net_capacitance;"
  puts $fh "    index_1 (\"$ram_load_min, $ram_load_max\");"
  puts $fh "  \}"
  puts $fh "  lu_table_template (ram_check) \{"
  puts $fh "    variable_1 : related_pin_transition;"
  puts $fh "    variable_2 : constrained_pin_transition;"
  puts $fh "    index_1 (\"$ram_slew_min, $ram_slew_max\");"
  puts $fh "    index_2 (\"$ram_slew_min, $ram_slew_max\");"
  puts $fh "  \}"
}

# ----------------------------------------------------------------------------
# Find every wrapper instance
# ----------------------------------------------------------------------------
# The front end keeps one module per wrapper instance. Its array gives the
# shape, and the instance's cell type is then swapped for the shape name.
# Arrays of UT_RAM_BOX_BITS or fewer stay behind as flip-flops.
yosys memory_collect ut_ram_1*

set ram_shapes [dict create]
set ram_modules [dict create]
set found [string trim [yosys tee -q -s result.string select -list t:\$mem_v2]]
foreach path [split $found "\n"] {
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set memory [string range $path [expr {$index + 1}] end]
  set kind [lindex [split $module "$"] 0]
  if { $kind ne "ut_ram_1p" && $kind ne "ut_ram_1r1w" } {
    continue
  }
  set width [rtlil::get_param -uint $module $memory WIDTH]
  set depth [rtlil::get_param -uint $module $memory SIZE]
  set addr_w [rtlil::get_param -uint $module $memory ABITS]
  if { $width * $depth <= $::env(UT_RAM_BOX_BITS) } {
    continue
  }
  set name [ram_shape_name $kind $depth $width $addr_w]
  dict set ram_shapes $name [list $kind $width $addr_w $depth]
  dict set ram_modules $module $name
}

set box_file $::env(OBJECTS_DIR)/ram_boxes.v
set lib_file $::env(OBJECTS_DIR)/ram_boxes.lib
set box_fh [open $box_file w]
set lib_fh [open $lib_file w]
ram_write_header $lib_fh
dict for {name shape} $ram_shapes {
  lassign $shape kind width addr_w depth
  ram_write_box $box_fh $name $kind $width $addr_w
  ram_write_cell $lib_fh $name $kind $width $addr_w
}
puts $lib_fh "\}"
close $box_fh
close $lib_fh

# Hierarchical synthesis weighs every black box before it keeps a module.
if { [dict size $ram_shapes] > 0 } {
  yosys read_verilog -lib $box_file
  dict for {name shape} $ram_shapes {
    rtlil::set_attr -mod -uint $name gate_cost_equivalent 0
  }
}

dict for {module name} $ram_modules {
  yosys chtype -map $module $name
}

set report_fh [open $::env(REPORTS_DIR)/synth_ram_boxes.txt w]
dict for {module name} $ram_modules {
  lassign [dict get $ram_shapes $name] kind width addr_w depth
  puts $report_fh [format "%-48s %-28s %9d" [lindex [split $module "$"] end] $name [expr {$width * $depth}]]
}
close $report_fh
