[options]
mode prove
timeout 300
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top vh_arb_owed_formal --single-unit vh_arb_owed_sizes.vh vh_ffs.v vh_arb_owed.v vh_arb_owed_formal.sv
prep -top vh_arb_owed_formal
# Queue rows as flip-flops, because the induction step does not finish on an SMT array
memory_map
opt -fast

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/common/vh_ffs.v
../../rtl/arb/vh_arb_owed.v
vh_arb_owed_sizes.vh
vh_arb_owed_formal.sv
