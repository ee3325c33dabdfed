+incdir+rtl/include
rtl/trk/vh_trk_p0_choice.v
rtl/trk/vh_trk_p0.v
rtl/chk/vh_trk_p0_chk.sv
dv/unit/p0/tb_p0.sv
