# Report the worst setup path of the synthesized netlist at the slow corner

foreach lib $::env(YD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(YD_NETLIST)
link_design yd_pf
read_sdc $::env(YD_SDC)

# Time data pins only, because resets are not yet buffered
set reset_pins [get_pins -hierarchical -quiet */RESETN]
if {[llength $reset_pins] > 0} {
  set_false_path -through $reset_pins
}
report_checks -path_delay max -group_path_count 1 -digits 1 -fields {fanout}
report_wns -digits 1
report_tns -digits 1
