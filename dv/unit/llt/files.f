+incdir+rtl/include
rtl/common/vh_ram_1r1w.v
rtl/common/vh_secded_enc.v
rtl/common/vh_tag_dec.v
rtl/common/vh_secded_dec.v
rtl/llt/vh_llt.v
rtl/chk/vh_llt_chk.sv
dv/unit/llt/tb_llt.sv
