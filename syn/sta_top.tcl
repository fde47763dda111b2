foreach lib $::env(STA_LIBS) { read_liberty $lib }
read_verilog $::env(STA_NETLIST)
link_design hbc_top
read_sdc $::env(STA_SDC)
set corner $::env(STA_CORNER)
set out $::env(STA_OUT)

# The synchronized reset reaches every flop of every unit on one net, which is buffered only in
# layout, so it is false here as the reset port is in the unit runs.
set_false_path -through [get_pins u_rst_sync/rst_n_sync]

proc unit_pins {unit direction} {
  set cells [get_cells * -filter "ref_name == hbc_unit_$unit"]
  return [get_pins -of_objects $cells -filter "direction == $direction"]
}

# SLACK
puts [format "%s worst_setup_slack %.1f tns_setup %.1f worst_hold_slack %.1f tns_hold %.1f" $corner \
  [sta::worst_slack -max] [sta::total_negative_slack -max] \
  [sta::worst_slack -min] [sta::total_negative_slack -min]]
set fields {fanout capacitance slew input_pins}
foreach delay {max min} {
  report_checks -path_delay $delay -group_path_count 20 -endpoint_path_count 1 \
    -format full -fields $fields -digits 1 > $out/paths_${corner}_$delay.txt
  report_checks -path_delay $delay -group_path_count 2000 -endpoint_path_count 1 \
    -format end -digits 1 > $out/ends_${corner}_$delay.txt
}

# NAMED PATHS
set named [list \
  decode_tables_apb [list -through [unit_pins regs_decode output] \
    -through [unit_pins regs_tables output] -to [unit_pins regs_apb input]] \
  hot_tick_sched [list -through [get_pins u_rebalancer/hot*] \
    -through [unit_pins refresh_tick output] -to [unit_pins pc_sched input]] \
  derive_sched [list -through [get_pins u_sched_derive/sched_timing*] -to [unit_pins pc_sched input]] \
  tick_sched [list -through [unit_pins refresh_tick output] -to [unit_pins pc_sched input]]]
foreach {name args} $named {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay {*}$args]
    if {[llength $paths] == 0} {
      puts "$corner $name $delay no_path"
      continue
    }
    puts [format "%s %s %s slack %.1f" $corner $name $delay [get_property [lindex $paths 0] slack]]
    report_checks -path_delay $delay {*}$args -format full -fields $fields -digits 1 \
      > $out/named_${corner}_${name}_$delay.txt
  }
}
