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
# Reference flop
# ----------------------------------------------------------------------------
# The neighbouring units' registers hang on the same clock tree, so port
# delays are taken from the clock arrival at one of this unit's own flops.
# Relative to the ideal edge, every input would need hold buffers for the
# whole insertion delay once the clock is propagated.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match "*DFF*" [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference_pin $pin
    break
  }
}
set reference {}
if { $reference_pin ne "" } {
  set reference [list -reference_pin $reference_pin]
}

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Unit inputs come straight from another unit's output register, so the
# input budget covers clock to output and the wire between the two. The reset
# comes from the synchronizer's flop and gets the same budget.
set inputs [all_inputs -no_clocks]

set_input_delay  -max $in_delay_max  -clock clk {*}$reference $inputs
set_input_delay  -min $in_delay_min  -clock clk {*}$reference $inputs
set_output_delay -max $out_delay_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $out_delay_min -clock clk {*}$reference [all_outputs]

# ----------------------------------------------------------------------------
# Reset before placement
# ----------------------------------------------------------------------------
# rst_n is not buffered until placement, so its paths are excluded here.
# pnr_reset.tcl removes this exception before clock tree synthesis.
if { [llength [get_ports -quiet rst_n]] > 0 } {
  set_false_path -from [get_ports rst_n]
}
