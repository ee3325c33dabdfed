[tasks]
n3
n4
n5

[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc bitwuzla

[script]
n3: read_slang --top vh_rr_arb_formal -G N=3 vh_rr_arb.v vh_rr_arb_formal.sv
n4: read_slang --top vh_rr_arb_formal -G N=4 vh_rr_arb.v vh_rr_arb_formal.sv
n5: read_slang --top vh_rr_arb_formal -G N=5 vh_rr_arb.v vh_rr_arb_formal.sv
prep -top vh_rr_arb_formal

[files]
../../rtl/common/vh_rr_arb.v
vh_rr_arb_formal.sv
