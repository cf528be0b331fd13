# Report a routed unit again under the port budget in YD_PORT_BUDGET

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_1_fill.odb 6_1_fill.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Take the reference pin that the layout's port delays named
set signoff [open $::env(REPORTS_DIR)/6_yd_signoff.rpt]
set text [read $signoff]
close $signoff
if {![regexp -line {^reference_pin (\S+)$} $text -> name] || $name eq "none"} {
  error "no reference pin in the earlier sign-off report"
}
set reference_pin [get_pins [string map {[ \\[ ] \\]} $name]]
if {[llength $reference_pin] != 1} {
  error "reference pin $name not found"
}

# Apply the budget's port delays over those of the layout's constraints
source $::env(YD_PORT_BUDGET)

source [file join [file dirname [info script]] report_corners.tcl]
