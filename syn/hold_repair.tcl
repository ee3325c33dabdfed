# Hold repair without the resizer's buffer cap, for units whose macro write pins take
# their data straight from the unit's ports
rename repair_timing_helper repair_timing_helper_capped
proc repair_timing_helper { args } {
  repair_timing_helper_capped {*}$args -max_buffer_percent 100
}
