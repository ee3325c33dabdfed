+incdir+rtl/include
rtl/excl/vh_excl.v
rtl/chk/vh_excl_chk.sv
dv/unit/excl/tb_excl.sv
