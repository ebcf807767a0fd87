# ============================================================================
# pnr_reset.tcl : time the reset once it is buffered
# ============================================================================
# Run by the flow before clock tree synthesis as PRE_CTS_TCL. Placement has
# buffered rst_n by now, so its recovery and removal checks are timed from
# here on, and the SDC written after CTS keeps them.

if { [llength [get_ports -quiet rst_n]] > 0 } {
  unset_path_exceptions -from [get_ports rst_n]
}
