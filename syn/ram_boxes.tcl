# ============================================================================
# ram_boxes.tcl : RAM wrapper black boxes or platform macros
# ============================================================================
# Sourced by canonicalize.tcl, after elaboration and before the flow's
# memory check. Synthesis boxes each RAM shape with a
# Liberty cell of the macros' timing. Layout (UT_RAM_MACROS) builds each
# shape from the platform's macros instead.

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
# Macro tiling for layout
# ----------------------------------------------------------------------------
# One-port shapes of 2,048 words or more use fakeram7_2048x39, shallower ones
# fakeram7_256x256. 1R1W shapes use the fakeregfile macros.
proc ram_macro_for { kind depth } {
  if { $kind eq "ut_ram_1p" } {
    if { $depth >= 2048 } {
      return {fakeram7_2048x39 2048 39 11}
    }
    return {fakeram7_256x256 256 256 8}
  }
  if { $depth <= 64 } {
    return {fakeregfile_64x64 64 64 6}
  }
  return {fakeregfile_128x64 128 64 7}
}

proc ram_bits { signal high low } {
  if { $high < $low } {
    return ""
  }
  return "${signal}\[$high:$low\]"
}

proc ram_padded { signal width macro_bits addr_w } {
  set used [ram_bits $signal [expr {min($width, $addr_w) - 1}] 0]
  if { $width >= $macro_bits } {
    return "${signal}\[[expr {$macro_bits - 1}]:0\]"
  }
  return "\{[expr {$macro_bits - $width}]'d0, $used\}"
}

# The wrappers keep their read data until the next read, while a macro
# drives new data after every access. A hold register restores the
# wrapper's behaviour, so the netlist matches the RTL.
proc ram_write_macro_module { fh name kind width addr_w depth } {
  lassign [ram_macro_for $kind $depth] macro macro_depth macro_width macro_addr_w
  set banks [expr {($depth + $macro_depth - 1) / $macro_depth}]
  set columns [expr {($width + $macro_width - 1) / $macro_width}]
  set bank_w [expr {$addr_w - $macro_addr_w}]
  set row_w [expr {min($addr_w, $macro_addr_w)}]
  set line_w [expr {$columns * $macro_width}]
  if { $kind eq "ut_ram_1p" } {
    set read_addr addr_i
    set write_addr addr_i
    set read_en "en_i && !we_i"
    puts $fh "module $name (clk, en_i, we_i, addr_i, wdata_i, rdata_o);"
    puts $fh "  input clk;"
    puts $fh "  input en_i;"
    puts $fh "  input we_i;"
  } else {
    set read_addr raddr_i
    set write_addr waddr_i
    set read_en "re_i"
    puts $fh "module $name (clk, re_i, raddr_i, rdata_o, we_i, waddr_i, wdata_i);"
    puts $fh "  input clk;"
    puts $fh "  input re_i;"
    puts $fh "  input \[[expr {$addr_w - 1}]:0\] raddr_i;"
    puts $fh "  input we_i;"
  }
  foreach addr [lsort -unique [list $read_addr $write_addr]] {
    if { $addr ne "raddr_i" } {
      puts $fh "  input \[[expr {$addr_w - 1}]:0\] $addr;"
    }
  }
  puts $fh "  input \[[expr {$width - 1}]:0\] wdata_i;"
  puts $fh "  output \[[expr {$width - 1}]:0\] rdata_o;"
  puts $fh "  wire \[[expr {$banks * $line_w - 1}]:0\] macro_rdata;"
  if { $line_w > $width } {
    puts $fh "  wire \[[expr {$line_w - 1}]:0\] line_wdata = \{[expr {$line_w - $width}]'d0, wdata_i\};"
  } else {
    puts $fh "  wire \[[expr {$line_w - 1}]:0\] line_wdata = wdata_i;"
  }
  puts $fh "  reg read_q;"
  puts $fh "  reg \[[expr {$width - 1}]:0\] hold_q;"
  if { $banks > 1 } {
    puts $fh "  reg \[[expr {$bank_w - 1}]:0\] bank_q;"
    puts $fh "  wire \[[expr {$width - 1}]:0\] bank_rdata = macro_rdata\[bank_q * $line_w +: $width\];"
  } else {
    puts $fh "  wire \[[expr {$width - 1}]:0\] bank_rdata = macro_rdata\[[expr {$width - 1}]:0\];"
  }
  puts $fh "  assign rdata_o = read_q ? bank_rdata : hold_q;"
  puts $fh "  always @(posedge clk) begin"
  puts $fh "    read_q <= $read_en;"
  puts $fh "    hold_q <= rdata_o;"
  if { $banks > 1 } {
    puts $fh "    if ($read_en) bank_q <= ${read_addr}\[[expr {$addr_w - 1}]:$macro_addr_w\];"
  }
  puts $fh "  end"
  for { set bank 0 } { $bank < $banks } { incr bank } {
    set read_hit "1'b1"
    set write_hit "1'b1"
    if { $banks > 1 } {
      set read_hit "(${read_addr}\[[expr {$addr_w - 1}]:$macro_addr_w\] == $bank_w'd$bank)"
      set write_hit "(${write_addr}\[[expr {$addr_w - 1}]:$macro_addr_w\] == $bank_w'd$bank)"
    }
    for { set column 0 } { $column < $columns } { incr column } {
      set low [expr {$column * $macro_width}]
      set data "line_wdata\[[expr {$low + $macro_width - 1}]:$low\]"
      set out "macro_rdata\[[expr {$bank * $line_w + $low + $macro_width - 1}]:[expr {$bank * $line_w + $low}]\]"
      set read_row [ram_padded $read_addr $addr_w $macro_addr_w $addr_w]
      set write_row [ram_padded $write_addr $addr_w $macro_addr_w $addr_w]
      puts $fh "  $macro u_b${bank}_c${column} ("
      if { $kind eq "ut_ram_1p" } {
        puts $fh "    .clk(clk),"
        puts $fh "    .ce_in(en_i && $read_hit),"
        puts $fh "    .we_in(we_i),"
        puts $fh "    .addr_in($read_row),"
        puts $fh "    .wd_in($data),"
        puts $fh "    .rd_out($out)"
      } else {
        puts $fh "    .rclk(clk),"
        puts $fh "    .wclk(clk),"
        puts $fh "    .ren_in(re_i && $read_hit),"
        puts $fh "    .raddr_in($read_row),"
        puts $fh "    .rdata_out($out),"
        puts $fh "    .wen_in(we_i && $write_hit),"
        puts $fh "    .waddr_in($write_row),"
        puts $fh "    .wdata_in($data),"
        puts $fh "    .wmask_in(\{$macro_width\{1'b1\}\})"
      }
      puts $fh "  );"
    }
  }
  puts $fh "endmodule"
}

# ----------------------------------------------------------------------------
# Find every wrapper instance
# ----------------------------------------------------------------------------
# The front end keeps one module per wrapper instance. Its array gives the
# shape, and the instance's cell type is then swapped for the shape name.
# Arrays under UT_RAM_BOX_BITS stay behind as flip-flops.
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
  if { $width * $depth < $::env(UT_RAM_BOX_BITS) } {
    continue
  }
  set name [ram_shape_name $kind $depth $width $addr_w]
  dict set ram_shapes $name [list $kind $width $addr_w $depth]
  dict set ram_modules $module $name
}

set macros [expr {[info exists ::env(UT_RAM_MACROS)] && $::env(UT_RAM_MACROS) eq "1"}]
set box_file $::env(OBJECTS_DIR)/ram_boxes.v
set lib_file $::env(OBJECTS_DIR)/ram_boxes.lib
set box_fh [open $box_file w]
if { $macros } {
  dict for {name shape} $ram_shapes {
    lassign $shape kind width addr_w depth
    ram_write_macro_module $box_fh $name $kind $width $addr_w $depth
  }
  close $box_fh
  file delete -force $lib_file
  if { [dict size $ram_shapes] > 0 } {
    yosys read_verilog $box_file
  }
} else {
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
