+incdir+rtl/include
rtl/common/vh_ffs.v
rtl/arb/vh_arb_owed.v
rtl/arb/vh_arb_hold.v
rtl/arb/vh_arb.v
rtl/chk/vh_arb_chk.sv
rtl/chk/vh_arb_hold_chk.sv
rtl/chk/vh_arb_owed_chk.sv
dv/unit/arb/tb_arb.sv
