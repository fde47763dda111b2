# The top level and every unit share the constraints of the unit layouts. Those name the design
# through the flow's environment, which is set here from the linked design when it is missing.
if {![info exists ::env(DESIGN_NAME)]} {
  set ::env(DESIGN_NAME) [current_design]
}
source [file join [file dirname [info script]] .. pnr constraint.sdc]

# RESET
# A unit's reset port drives every flop of the unit on one net, which is buffered only in layout,
# so it is not timed before placement. In the top it only reaches the reset synchronizer, and the
# synchronized reset is timed.
set_false_path -from [get_ports rst_n]
