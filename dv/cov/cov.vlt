`verilator_config
// Coverage counts the RTL only, so the testbenches and the bound checkers are left out
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/chk/*"
