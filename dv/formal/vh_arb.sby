[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --top vh_arb_formal --single-unit vh_arb_sizes.vh vh_ffs.v vh_arb_owed.v vh_arb_hold.v vh_arb.v vh_arb_formal.sv
prep -top vh_arb_formal
memory_map
opt -fast

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/include/vh_flit.vh
../../rtl/include/vh_regmap.vh
../../rtl/common/vh_ffs.v
../../rtl/arb/vh_arb_owed.v
../../rtl/arb/vh_arb_hold.v
../../rtl/arb/vh_arb.v
vh_arb_sizes.vh
vh_arb_formal.sv
