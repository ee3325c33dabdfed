[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top vh_ing_crd_formal -I . vh_ing_crd.v vh_ing_crd_formal.sv
prep -top vh_ing_crd_formal

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/ing/vh_ing_crd.v
vh_ing_crd_formal.sv
