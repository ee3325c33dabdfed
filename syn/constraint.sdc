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

# In the slice the reset port feeds only the synchronizer, whose release is retimed inside
# it, so it is a false path. A unit's reset port is driven by that synchronizer's output
# flop, which sits on the unit's own clock tree, so we launch it from the clock at one of
# the unit's register clock pins. Recovery and removal are then checked on every pin.
if {$::env(DESIGN_NAME) eq "vh_home"} {
  set_false_path -from [get_ports rst_n]
} else {
  set rst_reference [lindex [all_registers -clock_pins] 0]
  set_input_delay -clock core_clock -max [expr $clk_period * 0.25] \
    -reference_pin $rst_reference [get_ports rst_n]
  set_input_delay -clock core_clock -min 20 -reference_pin $rst_reference [get_ports rst_n]
}
