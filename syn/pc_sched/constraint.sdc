set clk_period 2500
set io_delay [expr {$clk_period * 0.2}]

create_clock -name core_clock -period $clk_period [get_ports clk]

# Reset is asynchronous and unbuffered before placement, so it is not timed here.
set_false_path -from [get_ports rst_n]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay $io_delay -clock core_clock $data_inputs
set_output_delay $io_delay -clock core_clock [all_outputs]
