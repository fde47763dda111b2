source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_2_route.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]
set block [ord::get_db_block]
set results $::env(RESULTS_DIR)
set drc_report $::env(REPORTS_DIR)/5_route_drc_eco.rpt

# RIP-UP
global_route -start_incremental
foreach name $::env(ECO_NETS) {
  set net [$block findNet $name]
  if { $net == "NULL" } {
    error "eco: no net $name"
  }
  set wire [$net getWire]
  if { $wire != "NULL" } {
    odb::dbWire_destroy $wire
  }
  puts "eco: ripped up $name"
}
global_route -end_incremental

# REROUTE
detailed_route -output_drc $drc_report -droute_end_iter 64 -verbose 1
if { ![design_is_routed] } {
  error "eco: design has unrouted nets"
}
set violations 0
if { [file exists $drc_report] } {
  set report [open $drc_report]
  set violations [regexp -all -line {^violation type:} [read $report]]
  close $report
}
puts "eco: violations $violations"

# The flow's routed design is kept beside the patched one, and every later step is run again.
file rename -force $results/5_2_route.odb $results/5_2_route_flow.odb
orfs_write_db $results/5_2_route.odb
foreach stale [glob -nocomplain $results/5_3_* $results/5_route.* $results/6_*] {
  file delete $stale
}
