# ============================================================================
# ut_unit.sdc : clock and port constraints for one unit
# ============================================================================

set clk_period      3103
set clk_port_name   clk
set in_delay_max    [expr {0.20 * $clk_period}]
set in_delay_min    0
set out_delay_max   [expr {0.20 * $clk_period}]
set out_delay_min   0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Unit inputs come straight from another unit's output register, so the
# input budget covers clock to output and the wire between the two.
# rst_n gets no delay before placement because it is not buffered until then.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_name $port] ne "rst_n" } {
    lappend data_inputs $port
  }
}

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]
