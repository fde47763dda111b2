current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_delay_max [expr {$clk_period * 0.2}]

# The fast-corner clock-to-Q of the smallest flop (DFFHQNx1, 30 ps), so that a unit input is held
# as long as a register of the next unit holds it.
set io_delay_min 30

# Thermal pins to their first synchronizer stage
set temp_delay_max 500

create_clock -name core_clock -period $clk_period [get_ports clk]

set temp_inputs [get_ports -quiet {temperature* hbm_temp*}]
set sync_inputs [all_inputs -no_clocks]
foreach port $temp_inputs {
  set sync_inputs [lsearch -inline -all -not -exact $sync_inputs $port]
}

# PORT DELAYS
set_input_delay -max $io_delay_max -clock core_clock $sync_inputs
set_input_delay -min $io_delay_min -clock core_clock $sync_inputs
set_output_delay -max $io_delay_max -clock core_clock [all_outputs]

# An output must not change before the next unit's input delay lets it.
set_output_delay -min [expr {-$io_delay_min}] -clock core_clock [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# TEMPERATURE
# The thermal bits are asynchronous. Each one must reach its first synchronizer flop within
# 500 ps, so that the bits of one change, which reach the pins within 1.25 ns of one another, are
# taken at most one edge apart. Hold is not timed on them for the same reason.
if {[llength $temp_inputs] > 0} {
  set_input_delay 0 -clock core_clock $temp_inputs
  set_false_path -hold -from $temp_inputs
  set_max_delay $temp_delay_max -ignore_clock_latency -from $temp_inputs
}
