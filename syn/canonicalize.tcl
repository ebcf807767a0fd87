# ============================================================================
# canonicalize.tcl : shared unit copies and RAM boxes before synthesis
# ============================================================================
# Sourced by Yosys through SYNTH_CANONICALIZE_TCL.

# ----------------------------------------------------------------------------
# One copy of each shared module
# ----------------------------------------------------------------------------
# The front end keeps one module per instance, so the eight risk gates or
# trigger ways were mapped eight times. Modules named in UT_SHARED_MODULES
# take their strategy or way number from a port, and every instance gets the
# unit's one value of each count parameter, so their copies are identical.
# Every instance is pointed at the first copy.
if { [info exists ::env(UT_SHARED_MODULES)] } {
  foreach base $::env(UT_SHARED_MODULES) {
    set copies [lsort [split [string trim [yosys tee -q -s result.string select -list-mod "${base}\$*"]] "\n"]]
    if { [llength $copies] < 2 } {
      continue
    }
    set kept [lindex $copies 0]
    foreach copy [lrange $copies 1 end] {
      yosys chtype -map $copy $kept
    }
  }
  yosys hierarchy -top $::env(DESIGN_NAME)
}

# ----------------------------------------------------------------------------
# RAM wrappers
# ----------------------------------------------------------------------------
source [file join [file dirname [info script]] ram_boxes.tcl]
