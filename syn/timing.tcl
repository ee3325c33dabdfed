# Timing and size of the synthesized netlist before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset tree is not buffered until placement, so only data pins are timed here
set_false_path -to [all_registers -async_pins]

puts "\nCells and area"
report_cell_usage
report_design_area

puts "\nSetup, worst slack and total negative slack (ps)"
report_worst_slack -max
report_tns -max
puts "failing endpoints [sta::endpoint_violation_count max] of [sta::endpoint_count]"

puts "\nWorst setup paths, one per endpoint"
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format summary

puts "\nWorst setup path"
report_checks -path_delay max -fields {fanout} -digits 1
