[options]
mode prove
timeout 300
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang --top vh_excl_formal -I . vh_excl.v vh_excl_formal.sv
prep -top vh_excl_formal

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/excl/vh_excl.v
vh_excl_formal.sv
