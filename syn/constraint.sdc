# Vergennes-HN timing constraints (ASAP7 units are picoseconds)
current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk]

# Every port other than the clock is registered on the other side of its link. In a unit
# layout that register sits on the same clock tree as the unit's own flops, so we time the
# ports from the clock at one of the unit's register clock pins. Otherwise the inputs of a
# unit with flops right behind its ports all fail hold by the clock insertion delay.
if {$::env(DESIGN_NAME) eq "vh_home"} {
  set io_reference {}
} else {
  set io_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}
set io_ports_in [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr $clk_period * 0.25] {*}$io_reference $io_ports_in
set_input_delay -clock core_clock -min 20 {*}$io_reference $io_ports_in
set_output_delay -clock core_clock -max [expr $clk_period * 0.25] {*}$io_reference [all_outputs]
set_output_delay -clock core_clock -min 20 {*}$io_reference [all_outputs]

# Reset ports are timed like any other input, and no reset pin is a false path, so every
# layout step checks recovery and removal on every reset pin (OpenSTA's default, which
# syn/signoff.tcl sets again). The slice's rst_n feeds the synchronizer and also the egress
# credit counters, which leave reset with it, so the mesh must release it synchronously to
# the clock. In a vh_egr layout that arc starts at the crd_rst_n port.
