# Vergennes-HN timing constraints (ASAP7 units are picoseconds)
current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk]

# Every port other than the clock and the reset is registered on the other side of its link
set io_ports_in [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -clock core_clock -max [expr $clk_period * 0.25] $io_ports_in
set_input_delay -clock core_clock -min 20 $io_ports_in
set_output_delay -clock core_clock -max [expr $clk_period * 0.25] [all_outputs]
set_output_delay -clock core_clock -min 20 [all_outputs]

# The reset is asynchronous and released through the synchronizer inside the block
set_false_path -from [get_ports rst_n]
